Formal proofs
=============

We prove the properties that simulation is most likely to miss on the formal
build: two paths, 16-word frames and a 32-word deskew buffer. Each proof is a
SymbiYosys run of a small harness in ``formal/`` that instantiates the units
as they are, drives them from free inputs under stated assumptions and checks
immediate assertions. Every property is also written as a concurrent SVA
assertion in the same harness, and the harnesses run with random stimulus in
the simulator as the tests of ``dv/unit/formal_sva/``.

All proofs here are bounded model checks. A bounded proof shows that no trace
of up to the stated number of cycles from reset breaks a property. It says
nothing about longer traces, which is why every depth below is given with the
point of the traffic that it reaches.

Running the proofs
------------------

``formal/run_formal.sh`` runs every task of every ``formal/*.sby`` file, writes
the work folders and logs to ``build/formal/`` and ends with the line
``N passed, N failed``. A failed property, an error, an undecided result or a
run that exceeds ``FORMAL_TIMEOUT`` seconds (1,200 by default) counts as a
failure. It must run from a machine with SymbiYosys, Yosys with ``read_slang``,
Yices and ABC.

How the harnesses see the data
------------------------------

Only the order of entities matters to these properties, never their contents,
so each harness gives every entity a small tag in its low bits and leaves the
other bits zero.

The mapper harnesses give entity n of the container the tag ``{n, n == T, 1}``:
bit 0 marks a data entity (the stuff entity is all zeros), bit 1 is set on the
entity whose index equals a symbolic value T chosen at reset, and the index n
sits above. The proof only looks at bits 0 and 1. If the entity with flag set
leaves at place T of the data stream, and no other entity leaves there, for
every T, then the stream out equals the stream in: nothing is lost, repeated
or moved. Simulation compares the whole tag of every entity.

The deskew harness writes its path index and the low ten bits of the word's
``{seq, word}`` position into every word, so a word read at pointer R must
carry R and its own path index.

The large arrays are the main cost of these proofs, so the harnesses replace
the flop array under ``bl_ram_sp`` with a proof model,
``formal/bl_fv_ram_flops.sv``. It keeps only the tag bits of every 128-bit
entity. With ``FV_RAM_ROWS`` it keeps 16 rows and folds the address, which is
exact while the user holds fewer than 16 unread rows, and the mapper harnesses
stop the container (and start the demap reads) before that. With
``FV_RAM_REBUILD`` (deskew) a row keeps the tag of its first word alone and
rebuilds the second as the following position, and every write is asserted
to hold exactly such a pair. The units themselves are read unchanged, with
``SYNTHESIS`` defined so that their own concurrent assertions stay out of the
proof.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Run
     - Property
     - Harness and assumptions
   * - ``gmp_map_count`` task ``count``
     - Every frame's rows carry exactly Cm data entities. Lanes at and above
       the frame's member count carry stuff, and the first row of every frame
       is flagged.
     - ``bl_gmp_map`` with free container beats and free JC loads (Cm ≤ P,
       mask within the two paths, at most two JCs queued). Rows are taken
       every cycle. The entity keeps only its data marker.
   * - ``gmp_map_count`` task ``order``
     - Data entities leave in container order, none lost or repeated: the
       tracked entity leaves at its own place for every T.
     - As above, with the full tag marker and flag kept.
   * - ``gmp_map_count`` task ``order_stall``
     - The same order property under back-pressure.
     - Row ready is free, and the lane values of the sigma-delta rule are cut
       to free values, so the order must hold for any pattern of data lanes,
       not only the rule's.
   * - ``map_demap``
     - The demapper's beats are the container stream the mapper was given,
       with no error flag, and each frame is demapped with the Cm that was
       sent.
     - Mapper rows go straight into ``bl_gmp_demap`` with their frame's JC,
       with two idle cycles between frames for the overhead words. Rows are
       taken every cycle otherwise, no JC is lost, demap reads are free.
   * - ``stripe_deskew``
     - Every word that ``bl_deskew`` passes as valid is the word of that path
       at the read pointer, and rows leave in pointer order except across a
       realignment.
     - ``bl_deskew`` alone with one free writer per path. Each writer writes
       consecutive positions at its own free cadence, both paths are locked
       from the first cycle, path 0 starts in a fixed frame and path 1 at any
       skew within DESKEW_WORDS − 2 × guard − 6 = 22 words of it, guard 2,
       minimum-latency mode.

Every harness holds reset in the first cycle only. The mapper harnesses also
exclude traces in which the mapper reports an overflow or an underflow of the
GMP buffer, because an underflow sends stuff in a data place by design.

What is cut
-----------

The stripe, the line and the two aligners are not in the deskew proof. The
whole chain did not fit in a bounded proof of a few minutes, and we replaced
it with free writers that write what the aligners would: consecutive
``{seq, word}`` positions of one stream, at any skew. The first aligned row
leaves about 70 cycles after reset at this size, because the read pointer is
placed at least 32 words ahead of the latest path and waits for it.

The count and order proofs take a row every cycle, and the stall proof frees
the lane values, so the rule itself (which lane of which row carries data) is
only checked in simulation. The map-to-demap proof takes rows every cycle and loses
no JC, and the demapper's handling of a lost JC is left to its unit tests.

The resize property (both ends switch on the same sequence number and every
transaction ends within the stated bound) is not proved: ``bl_resize`` had not
landed when these proofs were written.

Results
-------

The runs below were made with the ``.sby`` files as committed, on a shared
machine under heavy load, so the times are upper figures. Steps count clock
cycles from the reset cycle. With rows taken every cycle the mapper's first
row leaves at about step 10 and its frames end at about steps 23, 37 and 51,
and the first demapped beat leaves the demap FIFO at about step 27.

.. list-table::
   :header-rows: 1
   :widths: 26 14 8 10 42

   * - Run
     - Engine
     - Depth
     - Result
     - Time and reach
   * - ``gmp_map_count`` ``count``
     - smtbmc yices
     - 44
     - pass
     - 350 s. Two whole frames with their Cm checks and the start of a third.
   * - ``gmp_map_count`` ``order``
     - smtbmc yices
     - 22
     - pass
     - 197 s. About twelve rows of the first frame.
   * - ``gmp_map_count`` ``order_stall``
     - smtbmc yices
     - 20
     - pass
     - 180 s. About ten row transfers with free stalls.
   * - ``map_demap``
     - smtbmc yices
     - 32
     - pass
     - 196 s. The first demapped beats and the Cm of the first two frames.
       A run at depth 40 also passed, in 900 s.
   * - ``stripe_deskew`` ``prove``
     - abc bmc3
     - 44
     - pass
     - 60 s. No aligned row leaves this early, so only the proof model's
       write check is exercised, and the row properties are not yet shown.
   * - ``stripe_deskew`` ``cover``
     - smtbmc yices
     - 80
     - not finished
     - Stopped after 16 minutes at step 56 without reaching a row in which
       both paths are valid. In simulation the first such row leaves about
       70 cycles after reset.

As a check that the proofs can fail, a copy of ``bl_gmp_map`` that reads each
lane's entity one place too far in the realignment buffer was run through the
``order`` task, which found the fault at step 11 in 10 s. In simulation, a
mapper whose data test reads ``<=`` instead of ``<``, and a deskew that returns
the high word of a pair for the low one, both fail their tests.

The deskew property is therefore not proved. A bounded proof deep enough to
pass the first aligned rows (over 70 cycles) is beyond a few minutes with
this harness, and it needs either a cheaper writer or an invariant that lets
k-induction close.

Simulation of the same properties
---------------------------------

The harnesses compiled without ``FORMAL`` carry the properties as concurrent
assertions, and the testbenches ``tb_fv_map`` and ``tb_fv_deskew`` drive them
with random traffic on fixed seeds. There the full RAMs are used, every
entity's tag is compared, and the mapper's data lanes are also checked against
a running remainder (j × Cm) mod P. The tests of ``dv/unit/formal_sva/tests.list``
run the mapper at two paths and 16-word frames and at four paths and 32-word
frames, the mapper into the demapper at two and eight paths, and the deskew at
random skews, at ±22 words, with a 60 % write cadence and in fixed-latency mode.
