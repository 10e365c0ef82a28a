// Line model of one direction: ready cadence, delay, bit errors and loss of signal per path
module bl_tb_line
  import bl_tlm_pkg::*;
  import bl_tb_pkg::*;
#(
    parameter string NAME = "line",
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input  logic                               i_clk_tx,
    input  logic                               i_clk_rx,
    input  logic                               i_tx_rst,  // transmit datapath in reset
    input  logic [NUM_PATHS-1:0]               i_tx_valid,
    output logic [NUM_PATHS-1:0]               o_tx_ready,
    input  logic [NUM_PATHS-1:0][127:0]        i_tx_data,
    output logic [NUM_PATHS-1:0]               o_rx_valid,
    output logic [NUM_PATHS-1:0][127:0]        o_rx_data
);

  typedef struct {
    logic [127:0] data;
    realtime      due;
    int unsigned  min_gap;  // receive cycles without valid that must come before this word
  } flight_t;

  // Settings, written by the test
  int unsigned   rate_num = 23;   // ready cadence r = rate_num / rate_den
  int unsigned   rate_den = 25;
  int unsigned   rx_rate_num = 1; // valid cadence ceiling at the receiver
  int unsigned   rx_rate_den = 1;
  realtime       tx_period = 2222.0;
  int unsigned   delay_cycles[NUM_PATHS];
  bit            los[NUM_PATHS];        // words pulled now are lost
  bit            hold_ready[NUM_PATHS]; // line stops pulling
  bit            allow_stop;            // a path may drop valid without its word moving
  int unsigned   oh_hit_percent;        // chance per frame and path of one overhead bit error
  int unsigned   pay_hit_percent;       // chance per frame and path of one payload bit error
  int unsigned   oh_hit_spacing = 4;    // frames between overhead hits on one path
  int            jc_kill_seq = -1;      // both JC copies of this frame hit on every path
  int            slip_path = -1;        // path that slips in frame slip_seq, from word slip_word on
  int            slip_seq = -1;
  int unsigned   slip_word = 2;
  int            slip_words;            // words dropped, or repeated when negative
  int            msg_hit_seq = -1;      // first frame whose message channels are hit on every path
  int unsigned   msg_hit_frames;        // frames hit from msg_hit_seq on
  bit            msg_hit_req = 1'b1;    // request channel, word 1 bits 79:40
  bit            msg_hit_rsp = 1'b1;    // response channel, word 1 bits 39:0
  int            loss_path = -1;        // path that loses every word pulled from word loss_word of frame loss_seq
  int            loss_seq = -1;
  int unsigned   loss_word = 2;
  int unsigned   loss_words = 512;      // words lost from there on
  int            gap_path = -1;         // path that drops gap_words words from word gap_word of frame gap_seq
  int            gap_seq = -1;
  int unsigned   gap_word = 2;
  int unsigned   gap_words;             // zero for a pause that loses nothing
  int unsigned   gap_cycles;            // receive cycles without valid before the word after the gap
  int unsigned   jitter_cycles[NUM_PATHS];  // extra delay of each word, up to this many cycles
  int            msg_put_seq = -1;      // first frame whose request channel carries msg_put on every path
  int unsigned   msg_put_frames;        // frames given msg_put from msg_put_seq on
  msg_t          msg_put;               // sent with a good CRC in place of the sender's own
  bit            dark;                  // every word of every path is lost
  bit            hold_all;              // every path keeps its words at the receiver, and loses none
  int            dead_seq[NUM_PATHS];   // path lost for good from word dead_word of this frame, or -1
  int unsigned   dead_word[NUM_PATHS];
  int            oh0_hit_seq = -1;      // frame whose word 0 gets one bit flipped on the paths of oh0_hit_paths
  logic [NUM_PATHS-1:0] oh0_hit_paths;
  int unsigned   oh0_hit_lsb = 64;      // the bit is drawn from oh0_hit_lsb to oh0_hit_msb (the report by default)
  int unsigned   oh0_hit_msb = 79;
  int            tod_flip_seq = -1;     // frame whose TD bit 75 is flipped on every path, ID CRC made good again
  bl_tb_hit_log  hits;

  // Results
  longint unsigned words_moved[NUM_PATHS];
  longint unsigned words_lost[NUM_PATHS];
  longint unsigned words_slipped;
  longint unsigned loss_words_left;
  longint unsigned loss_payload_lost;   // payload words lost to the last loss window
  longint unsigned loss_started;        // transmit cycle of its first lost word
  longint unsigned gap_dropped;
  longint unsigned gaps_done;
  longint unsigned tx_cycle;
  bit              dead[NUM_PATHS];       // lost for good since dead_cycle
  longint unsigned dead_cycle[NUM_PATHS]; // transmit cycle of the first word lost
  logic [15:0]     dead_frame[NUM_PATHS]; // frame of that word
  longint unsigned oh0_hits_done;
  int unsigned     errors;
  string           first_error;

  flight_t       flight[NUM_PATHS][$];
  int unsigned   tx_acc[NUM_PATHS];
  int unsigned   rx_acc[NUM_PATHS];

  // Transmit-side frame position, to aim the bit errors
  bit            tracked[NUM_PATHS];
  int unsigned   word_index[NUM_PATHS];
  logic [15:0]   frame_seq[NUM_PATHS];
  int unsigned   frames_since_oh_hit[NUM_PATHS];
  int            oh_hit_word[NUM_PATHS];   // word of this frame to hit in the overhead, or -1
  int            oh_hit_bit[NUM_PATHS];
  hit_field_e    oh_hit_field[NUM_PATHS];
  int            pay_hit_word[NUM_PATHS];
  int            pay_hit_bit[NUM_PATHS];
  int unsigned   slip_drop_left;
  int unsigned   gap_drop_left;
  int            gap_last_path = -1;
  int unsigned   gap_pending_cycles;
  int unsigned   rx_idle[NUM_PATHS];

  logic [NUM_PATHS-1:0] last_valid;
  logic [NUM_PATHS-1:0] last_ready;
  logic [NUM_PATHS-1:0][127:0] last_data;

  function automatic void note_error(string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s: %s", NAME, what);
  endfunction

  initial begin
    o_tx_ready = '0;
    o_rx_valid = '0;
    o_rx_data = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      tx_acc[p] = $urandom_range(0, rate_den - 1);
      oh_hit_word[p] = -1;
      pay_hit_word[p] = -1;
      frames_since_oh_hit[p] = oh_hit_spacing;
      dead_seq[p] = -1;
    end
  end

  // Path p is lost for good from word `word` of frame `seq` on, as the
  // transmitter counts them, until revive()
  function automatic void fail_for_good(int unsigned p, logic [15:0] seq, int unsigned word);
    dead_seq[p] = int'(seq);
    dead_word[p] = word;
  endfunction

  function automatic void revive(int unsigned p);
    dead_seq[p] = -1;
    dead[p] = 1'b0;
  endfunction

  // Plans the bit errors of the frame that starts with this word
  function automatic void plan_hits(int p);
    oh_hit_word[p] = -1;
    pay_hit_word[p] = -1;
    frames_since_oh_hit[p]++;
    if (oh_hit_percent > 0 && frames_since_oh_hit[p] >= oh_hit_spacing && $urandom_range(99) < oh_hit_percent) begin
      frames_since_oh_hit[p] = 0;
      oh_hit_field[p] = hit_field_e'($urandom_range(int'(HIT_ID), int'(HIT_MSG)));
      case (oh_hit_field[p])
        HIT_ID: begin
          oh_hit_word[p] = 0;
          oh_hit_bit[p] = $urandom_range(48, 127);
        end
        HIT_JC_NEW: begin
          oh_hit_word[p] = 0;
          oh_hit_bit[p] = $urandom_range(0, 47);
        end
        HIT_JC_REP: begin
          oh_hit_word[p] = 1;
          oh_hit_bit[p] = $urandom_range(80, 127);
        end
        default: begin
          oh_hit_word[p] = 1;
          oh_hit_bit[p] = $urandom_range(0, 79);
        end
      endcase
    end
    if (pay_hit_percent > 0 && $urandom_range(99) < pay_hit_percent) begin
      pay_hit_word[p] = $urandom_range(2, FRAME_WORDS - 1);
      pay_hit_bit[p] = $urandom_range(0, 127);
    end
  endfunction

  function automatic realtime due_time(int p);
    int unsigned jitter = jitter_cycles[p] > 0 ? $urandom_range(0, jitter_cycles[p]) : 0;
    return $realtime + (delay_cycles[p] + jitter) * tx_period;
  endfunction

  // Transmit side: ready cadence, word capture, bit errors
  always @(posedge i_clk_tx) begin
    tx_cycle++;
    for (int p = 0; p < NUM_PATHS; p++) begin
      logic [127:0] word;
      if (i_tx_rst !== 1'b1 && $isunknown(i_tx_valid[p])) note_error($sformatf("path %0d: tx valid is X", p));

      // held word must stay until it moves
      if (last_valid[p] && !last_ready[p] && !allow_stop && i_tx_rst !== 1'b1) begin
        if (i_tx_valid[p] !== 1'b1) note_error($sformatf("path %0d: valid fell before the word moved", p));
        else if (i_tx_data[p] !== last_data[p]) note_error($sformatf("path %0d: held word changed", p));
      end
      last_valid[p] <= (i_tx_valid[p] === 1'b1);
      last_ready[p] <= o_tx_ready[p];
      last_data[p] <= i_tx_data[p];

      if (i_tx_valid[p] === 1'b1 && o_tx_ready[p]) begin
        word = i_tx_data[p];
        words_moved[p]++;

        // frame position before any damage
        if ((!tracked[p] || word_index[p] + 1 >= FRAME_WORDS) && is_candidate(word)) begin
          tracked[p] = 1'b1;
          word_index[p] = 0;
          frame_seq[p] = word[95:80];
          plan_hits(p);
        end else if (tracked[p]) begin
          word_index[p]++;
          if (word_index[p] >= FRAME_WORDS) tracked[p] = 1'b0;
        end

        if (tracked[p] && int'(word_index[p]) == oh_hit_word[p]) begin
          word[oh_hit_bit[p]] = ~word[oh_hit_bit[p]];
          if (hits != null) hits.add(oh_hit_field[p], frame_seq[p], p, word_index[p]);
        end
        // JC(n) travels as the new copy of frame n-1 and the repeat copy of frame n
        if (tracked[p] && jc_kill_seq >= 0) begin
          if (word_index[p] == 0 && frame_seq[p] == 16'(jc_kill_seq - 1)) begin
            word[$urandom_range(0, 47)] ^= 1'b1;
            if (hits != null) hits.add(HIT_JC_NEW, frame_seq[p], p, 0);
          end
          if (word_index[p] == 1 && frame_seq[p] == 16'(jc_kill_seq)) begin
            word[$urandom_range(80, 127)] ^= 1'b1;
            if (hits != null) hits.add(HIT_JC_REP, frame_seq[p], p, 1);
          end
        end
        if (tracked[p] && word_index[p] == 1 && msg_put_seq >= 0 &&
            16'(frame_seq[p] - 16'(msg_put_seq)) < 16'(msg_put_frames))
          word[79:40] = msg_wire(msg_put);
        // one bit of each chosen channel, so that the message fails its CRC
        if (tracked[p] && word_index[p] == 1 && msg_hit_seq >= 0 &&
            16'(frame_seq[p] - 16'(msg_hit_seq)) < 16'(msg_hit_frames)) begin
          if (msg_hit_req) begin
            word[$urandom_range(40, 79)] ^= 1'b1;
            if (hits != null) hits.add(HIT_MSG, frame_seq[p], p, 1);
          end
          if (msg_hit_rsp) begin
            word[$urandom_range(0, 39)] ^= 1'b1;
            if (hits != null) hits.add(HIT_MSG, frame_seq[p], p, 1);
          end
        end
        if (tracked[p] && word_index[p] == 0 && oh0_hit_seq >= 0 && frame_seq[p] == 16'(oh0_hit_seq) &&
            oh0_hit_paths[p]) begin
          word[$urandom_range(oh0_hit_lsb, oh0_hit_msb)] ^= 1'b1;
          oh0_hits_done++;
          if (hits != null) hits.add(HIT_ID, frame_seq[p], p, 0);
        end
        if (tracked[p] && word_index[p] == 0 && tod_flip_seq >= 0 && frame_seq[p] == 16'(tod_flip_seq)) begin
          word[75] = ~word[75];
          word[63:48] = crc16_field(64'(word[95:64]), 32);
        end
        if (tracked[p] && int'(word_index[p]) == pay_hit_word[p]) begin
          word[pay_hit_bit[p]] = ~word[pay_hit_bit[p]];
          if (hits != null) begin
            hits.add(HIT_PAYLOAD, frame_seq[p], p, word_index[p]);
            hits.add_flip(frame_seq[p], p, word_index[p], pay_hit_bit[p]);
          end
        end

        // A slip leaves no pause in valid: a drop leaves a gap of one cycle
        // per word dropped, and repeated words follow at once. Every word of
        // the slipped frame from the slip on lands in the wrong place at the
        // far end, so each counts as a payload hit.
        if (p == slip_path && tracked[p] && frame_seq[p] == 16'(slip_seq) && word_index[p] >= slip_word) begin
          if (word_index[p] == slip_word) begin
            if (slip_words > 0) slip_drop_left = slip_words;
            repeat (slip_words < 0 ? -slip_words : 0) begin
              flight[p].push_back('{data: word, due: due_time(p), min_gap: 0});
              words_slipped++;
            end
          end
          if (hits != null) hits.add(HIT_PAYLOAD, frame_seq[p], p, word_index[p]);
        end
        // loss window and short gap, both timed by the frame position
        if (p == loss_path && tracked[p] && loss_words_left == 0 && frame_seq[p] == 16'(loss_seq) &&
            word_index[p] == loss_word) begin
          loss_words_left = loss_words;
          loss_payload_lost = 0;
          loss_started = tx_cycle;
        end
        if (p == gap_path && tracked[p] && frame_seq[p] == 16'(gap_seq) && word_index[p] == gap_word) begin
          gap_drop_left = gap_words;
          gap_pending_cycles = gap_cycles;
          gap_last_path = p;
          gap_path = -1;
          gaps_done++;
        end

        if (tracked[p] && dead_seq[p] >= 0 && frame_seq[p] == 16'(dead_seq[p]) && word_index[p] == dead_word[p]) begin
          dead[p] = 1'b1;
          dead_seq[p] = -1;
          dead_cycle[p] = tx_cycle;
          dead_frame[p] = frame_seq[p];
        end

        if (los[p] || dead[p] || dark) words_lost[p]++;
        else if (p == loss_path && loss_words_left > 0) begin
          words_lost[p]++;
          if (!tracked[p] || word_index[p] >= 2) loss_payload_lost++;
          if (--loss_words_left == 0) loss_path = -1;
        end else if (p == slip_path && slip_drop_left > 0) begin
          slip_drop_left--;
          words_slipped++;
        end else if (gap_drop_left > 0 && p == gap_last_path) begin
          gap_drop_left--;
          gap_dropped++;
          words_lost[p]++;
        end else begin
          flight[p].push_back('{data: word, due: due_time(p), min_gap: p == gap_last_path ? gap_pending_cycles : 0});
          if (p == gap_last_path) gap_pending_cycles = 0;
        end
      end

      // next cycle's ready
      tx_acc[p] += rate_num;
      if (tx_acc[p] >= rate_den && !hold_ready[p]) begin
        tx_acc[p] -= rate_den;
        o_tx_ready[p] <= 1'b1;
      end else begin
        if (tx_acc[p] >= 2 * rate_den) tx_acc[p] = 2 * rate_den - 1;
        o_tx_ready[p] <= 1'b0;
      end
    end
  end

  // Receive side: words come out once their delay has passed
  always @(posedge i_clk_rx) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      bit slot;
      flight_t head;
      rx_acc[p] += rx_rate_num;
      slot = rx_acc[p] >= rx_rate_den;
      if (slot) rx_acc[p] -= rx_rate_den;
      if (slot && !hold_all && flight[p].size() > 0 && flight[p][0].due <= $realtime &&
          flight[p][0].min_gap <= rx_idle[p]) begin
        head = flight[p].pop_front();
        o_rx_valid[p] <= 1'b1;
        o_rx_data[p] <= head.data;
        rx_idle[p] = 0;
      end else begin
        o_rx_valid[p] <= 1'b0;
        o_rx_data[p] <= {4{$urandom}};
        rx_idle[p]++;
      end
    end
  end

  // Empties the line, as after a restart of both ends
  function automatic void flush();
    for (int p = 0; p < NUM_PATHS; p++) begin
      flight[p].delete();
      tracked[p] = 1'b0;
    end
  endfunction

  function automatic int unsigned max_delay();
    int unsigned worst = 0;
    for (int p = 0; p < NUM_PATHS; p++) if (delay_cycles[p] > worst) worst = delay_cycles[p];
    return worst;
  endfunction

endmodule
