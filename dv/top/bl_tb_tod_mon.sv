// Time frames of one direction at the line ports: TM, TD and both ends' times at each word 0
module bl_tb_tod_mon
  import bl_tlm_pkg::*;
  import bl_tb_pkg::*;
#(
    parameter string NAME = "tod",
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input logic                        i_clk_tx,
    input logic [NUM_PATHS-1:0]        i_tx_valid,
    input logic [NUM_PATHS-1:0]        i_tx_ready,
    input logic [NUM_PATHS-1:0][127:0] i_tx_data,
    input logic                        i_clk_rx,
    input logic [NUM_PATHS-1:0]        i_rx_valid,
    input logic [NUM_PATHS-1:0][127:0] i_rx_data,
    input tod_t                        i_tx_tod,
    input longint                      i_tx_rest,
    input tod_t                        i_rx_tod,
    input longint                      i_rx_rest
);

  // Results
  tod_port_event_t departures[int];    // time frames with TM, by sequence number
  tod_port_event_t arrivals[int];      // the same at the receive port, lowest path of the cycle
  tod_sent_msg_t   sent[int];          // messages by time frame, from TD at the transmit port
  int              rx_td[int];         // TD of each frame at the receive port, from the first path to show it
  tod_rx_done_t    done[$];            // frames 0 and 117 at the receive port, for the checker
  tod_rx_break_t   breaks[$];          // jumps of the far sequence at the receive port
  realtime         load_from[int];     // by time frame s: where the sender may load its message,
  realtime         load_until[int];    // from word FRAME_WORDS - 33 of s + 1 to word 0 of s + 2
  tod_port_event_t departed[$];        // time frames (path -1) and their TM at the transmit port, in order
  tod_port_event_t arrived[$];
  longint unsigned time_frames_sent;
  longint unsigned tm_frames_sent;
  int unsigned     errors;
  string           first_error;
  bit              active = 1'b1;      // checks of TM and TD; off while the test expects stray frames
  bit              payload_copies;     // the client sends copies of word 0, so a frame starts only where one ends

  bit              tx_tracked[NUM_PATHS];
  int unsigned     tx_word[NUM_PATHS];
  bit              rx_tracked[NUM_PATHS];
  int unsigned     rx_word[NUM_PATHS];
  int              frame_td[int];      // TD of each frame at the transmit port, from its first path
  int              frame_tm[int];      // path with TM, or -1
  longint unsigned tx_cycle;
  longint unsigned rx_cycle;
  int              rx_last_seq = -1;
  int              rx_path_last[NUM_PATHS] = '{default: -1};
  int              rx_old_last = -1;   // the last frame before the latest jump
  int              rx_path_old[NUM_PATHS];  // and each path's last frame before it
  int              tx_last_seq = -1;

  // Times of the last 33 words that each path's line took
  localparam int unsigned LOAD_LAG = 33;
  realtime         tx_word_at[NUM_PATHS][LOAD_LAG];
  longint unsigned tx_words[NUM_PATHS];

  function automatic void note_error(string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s: %s", NAME, what);
  endfunction

  function automatic void forget();
    departures.delete();
    arrivals.delete();
    sent.delete();
    rx_td.delete();
    frame_td.delete();
    frame_tm.delete();
    load_from.delete();
    load_until.delete();
    for (int p = 0; p < NUM_PATHS; p++) begin
      tx_tracked[p] = 1'b0;
      rx_tracked[p] = 1'b0;
    end
  endfunction

  // The sender was reset, so its next frame may start at any word count. A cut just after word
  // 0 or 1 would otherwise hide the next word 0 behind the guard against word 1.
  function automatic void restart_tx();
    for (int p = 0; p < NUM_PATHS; p++) tx_tracked[p] = 1'b0;
  endfunction

  // Bits of one frame into the message of its multiframe
  function automatic void collect(ref tod_sent_msg_t messages[int], input logic [15:0] seq, input logic [1:0] td,
                                  input longint unsigned cycle);
    int s = int'({seq[15:7], 7'd0});
    int unsigned frame = seq[6:0];
    if (frame < TOD_MSG_FIRST_FRAME || frame > TOD_MSG_LAST_FRAME) return;
    if (frame == TOD_MSG_FIRST_FRAME || !messages.exists(s)) begin
      messages[s] = '{bits: '0, frames: 0, first_cycle: cycle, last_cycle: 0, next_seq: seq};
    end
    if (messages[s].next_seq != seq) return;
    messages[s].bits[235-2*frame-:2] = td;
    messages[s].frames++;
    messages[s].next_seq = seq + 16'd1;
    messages[s].last_cycle = cycle;
  endfunction

  // Word 0 of frame s + 2 on one path, and when that path took the word 33
  // words before it. The window spans every path, and it opens at time zero
  // when a path has not sent 33 words yet.
  function automatic void note_load(int s, realtime lag_at);
    if (!load_from.exists(s) || lag_at < load_from[s]) load_from[s] = lag_at;
    load_until[s] = $realtime;
    if (load_from.exists((s + 65536 - 256) % 65536)) begin
      load_from.delete((s + 65536 - 256) % 65536);
      load_until.delete((s + 65536 - 256) % 65536);
    end
  endfunction

  // The last old frame of the latest and of the earliest path, as the old
  // frames of the slower paths keep coming after the jump
  function automatic tod_rx_break_t old_frames(tod_rx_break_t brk);
    brk.last = 16'(rx_old_last);
    for (int p = 0; p < NUM_PATHS; p++)
      if (rx_path_old[p] >= 0 && 16'(16'(rx_path_old[p]) - brk.last) < 16'd4) brk.last = 16'(rx_path_old[p]);
    brk.lowest = brk.last;
    for (int p = 0; p < NUM_PATHS; p++)
      if (rx_path_old[p] >= 0 && 16'(brk.last - 16'(rx_path_old[p])) < 16'd64 &&
          16'(brk.last - 16'(rx_path_old[p])) > 16'(brk.last - brk.lowest))
        brk.lowest = 16'(rx_path_old[p]);
    return brk;
  endfunction

  function automatic tod_rx_break_t rx_break(logic [15:0] last, logic [15:0] first);
    int s = int'({last[15:7], 7'd0});
    tod_rx_break_t brk = '{last: last, lowest: last, first: first, opened: 1'b0, unbroken: 1'b1, frame2: 1'b0,
                           cycle: rx_cycle};
    brk = old_frames(brk);
    brk.frame2 = rx_td.exists(s + int'(TOD_MSG_FIRST_FRAME));
    brk.opened = brk.frame2 && rx_td[s+int'(TOD_MSG_FIRST_FRAME)][1];
    for (int frame = TOD_MSG_FIRST_FRAME; frame <= int'(last[6:0]); frame++)
      if (!rx_td.exists(s + frame)) brk.unbroken = 1'b0;
    return brk;
  endfunction

  // The far merge counts a lost frame 2 when it reads it, while the checker
  // counts that message only at its frame 117, so the counter may lead by one
  function automatic bit frame2_missed();
    int s = rx_last_seq - rx_last_seq % 128;
    int unsigned frame = rx_last_seq % 128;
    if (rx_last_seq < 0) return 0;
    return frame > TOD_MSG_FIRST_FRAME && frame < TOD_MSG_LAST_FRAME && !rx_td.exists(s + int'(TOD_MSG_FIRST_FRAME));
  endfunction

  function automatic tod_port_event_t port_event(logic [15:0] seq, int path, tod_t stamp, tod_t near_time,
                                                 longint near_rest, tod_t far_time, longint far_rest,
                                                 longint unsigned cycle);
    return '{seq: seq, path: path, stamp: stamp, near_time: near_time, near_rest: near_rest, far_time: far_time,
             far_rest: far_rest, cycle: cycle, at: $realtime};
  endfunction

  // Transmit port
  always @(posedge i_clk_tx) begin
    tx_cycle++;
    for (int p = 0; p < NUM_PATHS; p++) begin
      automatic logic [127:0] word = i_tx_data[p];
      oh_info_t info;
      int key;
      realtime lag_at;
      if (i_tx_valid[p] !== 1'b1 || i_tx_ready[p] !== 1'b1) continue;
      lag_at = tx_words[p] >= LOAD_LAG ? tx_word_at[p][tx_words[p] % LOAD_LAG] : 0;
      tx_word_at[p][tx_words[p] % LOAD_LAG] = $realtime;
      tx_words[p]++;
      if (!(is_candidate(word) && (!tx_tracked[p] || (payload_copies ? tx_word[p] + 1 >= FRAME_WORDS : tx_word[p] > 1))))
      begin
        if (tx_tracked[p]) tx_word[p]++;
        continue;
      end
      tx_tracked[p] = 1'b1;
      tx_word[p] = 0;
      info = parse_overhead(word, '0);
      key = int'(info.seq);
      if (info.seq[6:0] == 7'(TOD_MSG_FIRST_FRAME)) note_load(int'({info.seq[15:7], 7'd0}), lag_at);
      if (info.tm && info.seq[6:0] != 7'd0 && active)
        note_error($sformatf("path %0d: TM set in frame %0d, which is not a time frame", p, info.seq));
      // A transmit reset or a sequence preset reuses numbers, so what the
      // port showed before it must not pair with the new frames
      if (tx_last_seq >= 0 && key != tx_last_seq && 16'(info.seq - 16'(tx_last_seq)) != 16'd1) begin
        frame_td.delete();
        frame_tm.delete();
        departures.delete();
        sent.delete();
        load_from.delete();
        load_until.delete();
      end
      tx_last_seq = key;
      if (!frame_td.exists(key)) begin
        frame_td[key] = int'(info.td);
        frame_tm[key] = -1;
        if (info.seq[6:0] == 7'd0)
          departed.push_back(port_event(info.seq, -1, i_tx_tod, i_tx_tod, i_tx_rest, i_rx_tod, i_rx_rest, tx_cycle));
        if (frame_td.exists(int'(16'(info.seq - 16'd256)))) begin
          frame_td.delete(int'(16'(info.seq - 16'd256)));
          frame_tm.delete(int'(16'(info.seq - 16'd256)));
        end
        if (info.seq[6:0] == 7'd0) time_frames_sent++;
        collect(sent, info.seq, info.td, tx_cycle);
        if (active && (info.seq[6:0] < 7'(TOD_MSG_FIRST_FRAME) || info.seq[6:0] > 7'(TOD_MSG_LAST_FRAME)) &&
            info.td != 2'b00)
          note_error($sformatf("path %0d: TD %b in frame %0d outside the message", p, info.td, info.seq));
      end else if (frame_td[key] != int'(info.td) && active) begin
        note_error($sformatf("path %0d: TD %b in frame %0d, %b on the first path", p, info.td, info.seq,
                             2'(frame_td[key])));
      end
      if (info.tm) begin
        if (frame_tm[key] >= 0 && active)
          note_error($sformatf("frame %0d carries TM on paths %0d and %0d", info.seq, frame_tm[key], p));
        frame_tm[key] = p;
        tm_frames_sent++;
        departures[key] = port_event(info.seq, p, i_tx_tod, i_tx_tod, i_tx_rest, i_rx_tod, i_rx_rest, tx_cycle);
        departed.push_back(departures[key]);
      end
    end
  end

  // Message of time frame s as the far merge will see it, from the frames
  // that some path brought to the receive port
  function automatic void rx_message(int s, output bit complete, output logic [231:0] bits);
    complete = 1'b1;
    bits = '0;
    for (int frame = TOD_MSG_FIRST_FRAME; frame <= TOD_MSG_LAST_FRAME; frame++) begin
      int key = (s + frame) % 65536;
      if (!rx_td.exists(key)) complete = 1'b0;
      else bits[235-2*frame-:2] = 2'(rx_td[key]);
    end
  endfunction

  // Receive port. A frame 117 that reaches the port on some path tells the
  // checker that the far merge will complete the message soon.
  always @(posedge i_clk_rx) begin
    automatic bit stamped = 1'b0;
    rx_cycle++;
    for (int p = 0; p < NUM_PATHS; p++) begin
      automatic logic [127:0] word = i_rx_data[p];
      oh_info_t info;
      if (i_rx_valid[p] !== 1'b1) continue;
      if (!(is_candidate(word) && (!rx_tracked[p] || (payload_copies ? rx_word[p] + 1 >= FRAME_WORDS : rx_word[p] > 1))))
      begin
        if (rx_tracked[p]) rx_word[p]++;
        continue;
      end
      rx_tracked[p] = 1'b1;
      rx_word[p] = 0;
      info = parse_overhead(word, '0);
      if (info.index != 3'(p)) continue;
      // Paths that lag by a few frames show older numbers. A path that
      // comes back with a shorter delay jumps ahead, and the frames it
      // skipped still come on the slower paths, so the far merge sees them.
      // Any other jump is a restart of the far end. The old frames that the
      // slower paths still bring after it are no jump back.
      if (rx_old_last >= 0 && (16'(16'(rx_old_last) - info.seq) < 16'd64 || 16'(info.seq - 16'(rx_old_last)) < 16'd4) &&
          16'(info.seq - 16'(rx_last_seq)) > 16'd64 && 16'(info.seq - 16'(rx_last_seq)) < 16'hFFC0) begin
        rx_path_old[p] = int'(info.seq);
        if (breaks.size() > 0) breaks[$] = old_frames(breaks[$]);
        continue;
      end
      if (16'(info.seq - 16'(rx_last_seq)) != 16'd0 && 16'(info.seq - 16'(rx_last_seq)) < 16'hFFC0) begin
        if (rx_last_seq < 0 || 16'(info.seq - 16'(rx_last_seq)) > 16'd64) begin
          rx_path_old = rx_path_last;
          rx_old_last = rx_last_seq;
          if (rx_last_seq >= 0) breaks.push_back(rx_break(16'(rx_last_seq), info.seq));
          rx_td.delete();
          arrivals.delete();
        end
        rx_last_seq = int'(info.seq);
        rx_td[int'(info.seq)] = int'(info.td);
        if (rx_td.exists(int'(16'(info.seq - 16'd256)))) rx_td.delete(int'(16'(info.seq - 16'd256)));
        if (info.seq[6:0] == 7'd0) done.push_back('{seq: info.seq, frame: 0, cycle: rx_cycle, complete: 1'b0, bits: '0});
        if (info.seq[6:0] == 7'(TOD_MSG_LAST_FRAME)) begin
          automatic int s = int'({info.seq[15:7], 7'd0});
          automatic tod_rx_done_t finished = '{seq: 16'(s), frame: TOD_MSG_LAST_FRAME, cycle: rx_cycle, complete: 1'b0,
                                     bits: '0};
          rx_message(s, finished.complete, finished.bits);
          done.push_back(finished);
        end
      end else if (!rx_td.exists(int'(info.seq))) begin
        rx_td[int'(info.seq)] = int'(info.td);
      end
      rx_path_last[p] = int'(info.seq);
      if (info.tm && info.seq[6:0] == 7'd0 && !stamped) begin
        stamped = 1'b1;
        arrivals[int'(info.seq)] = port_event(info.seq, p, i_rx_tod, i_rx_tod, i_rx_rest, i_tx_tod, i_tx_rest,
                                              rx_cycle);
        arrived.push_back(arrivals[int'(info.seq)]);
      end
    end
  end

endmodule
