// Egress monitor: rebuilds packets every cycle and hands them to the scoreboard
module bl_tb_egress
  import bl_tlm_pkg::*;
#(
    parameter string NAME = "egress"
) (
    input logic          i_clk,
    input logic          i_flush,  // receive datapath in reset: a packet in flight is cut
    input logic          i_tvalid,
    input logic [1023:0] i_tdata,
    input logic [127:0]  i_tkeep,
    input logic          i_tlast,
    input logic          i_tuser
);

  // Packets are scored after this many cycles, so that the transmit
  // reconstruction has flagged the ones the line damaged
  int unsigned      score_delay = 4096;
  bl_tlm_scoreboard board;

  longint unsigned  packets;
  longint unsigned  marked;
  longint unsigned  cut;
  int unsigned      errors;
  string            first_error;

  bl_tlm_pkt        current;
  bl_tlm_pkt        waiting[$];
  longint unsigned  waiting_since[$];
  longint unsigned  cycle;

  function automatic void note_error(string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s: cycle %0d: %s", NAME, cycle, what);
  endfunction

  function automatic bit keep_ok(logic [127:0] keep);
    // ones from byte 0 up, then zeros
    logic [127:0] plus_one = keep + 128'd1;
    return keep[0] === 1'b1 && (plus_one & keep) == '0;
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (i_flush === 1'b1) begin
      if (current != null) cut++;
      current = null;
      // nothing is defined before the first clock edge of the reset
      if (i_tvalid === 1'b1 && cycle > 1) note_error("valid during the receive reset");
    end else if ($isunknown(i_tvalid)) begin
      note_error($sformatf("tvalid is %b", i_tvalid));
    end else if (i_tvalid) begin
      if ($isunknown({i_tlast, i_tuser, i_tkeep})) note_error("tlast, tuser or tkeep unknown with valid");
      if (current == null) current = new();
      if (!i_tlast && i_tkeep !== '1) note_error($sformatf("tkeep %h on a beat that is not the last", i_tkeep));
      if (i_tlast && !keep_ok(i_tkeep)) note_error($sformatf("last tkeep %h is not contiguous from byte 0", i_tkeep));
      if (!i_tlast && i_tuser) note_error("tuser on a beat that is not the last");
      for (int i = 0; i < 128; i++) if (i_tkeep[i]) current.data.push_back(i_tdata[8*i+:8]);
      if (i_tlast) begin
        current.err = i_tuser;
        current.id = packets++;
        current.cycle = cycle;
        if (i_tuser) marked++;
        waiting.push_back(current);
        waiting_since.push_back(cycle);
        current = null;
      end
    end

    while (waiting.size() > 0 && cycle - waiting_since[0] >= score_delay) begin
      void'(waiting_since.pop_front());
      if (board != null) void'(board.got(waiting.pop_front()));
      else void'(waiting.pop_front());
    end
  end

  // Scores every waiting packet at once, at the end of a test
  function automatic void drain();
    while (waiting.size() > 0) begin
      void'(waiting_since.pop_front());
      if (board != null) void'(board.got(waiting.pop_front()));
      else void'(waiting.pop_front());
    end
  endfunction

  function automatic bit in_flight();
    return current != null || waiting.size() > 0;
  endfunction

endmodule
