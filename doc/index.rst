Bolan-IMUX documents
====================

Bolan-IMUX is a flexible-rate container mapper and multipath inverse
multiplexer for a 400 Gb/s transponder. Its documents are these:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Document
     - Contents
   * - ``specification.rst``
     - The design: frame and overhead, entity placement, encapsulation,
       justification, alignment and deskew, resize, the parity member,
       the automatic shrink, the time-of-day transfer, errors, resets and
       parameters
   * - ``interface.rst``
     - Ports, client and line rules, register map, resets at the pins and
       the outcome of concurrent requests
   * - ``microarchitecture.rst``
     - What passes between the units, cycle by cycle
   * - ``resize_protocol.rst``
     - The resize and membership handshake and its model check
   * - ``units/``
     - One note per unit, with its control law or algorithm where it has
       one (GMP control and rate recovery among them)
   * - ``design_review.rst``
     - Findings of the design review with their fixes and covering tests
   * - ``testing.rst``
     - How the test runner runs a test and judges it
   * - ``formal.rst``
     - The small-size proofs: properties, harnesses, depths and results
   * - ``coverage.rst``
     - Line and branch coverage, the cover points and their results
   * - ``mutants.rst``
     - The mutant table of deliberate test bugs and how it is run
   * - ``implementation.rst``
     - Synthesis, layout, equivalence and the gate-level run, with results
