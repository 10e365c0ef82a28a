// Transmit frame timing of the requester. It measures the frame period for
// the slope check, counts frames since the transmit reset for the hold-off
// after it, and keeps the switch frame that an arming in this cycle would
// name, registered ahead from the number of the frame that started last.
module bl_resize_frame
  import bl_pkg::*;
#(
    parameter int unsigned TF_W = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_frame_start,
    input  logic [SEQ_W-1:0] i_frame_seq,
    input  logic [     15:0] i_timeout,
    input  logic [      3:0] i_switch_lead,
    output logic [ TF_W-1:0] o_tf,
    output logic             o_tf_valid,
    output logic [SEQ_W-1:0] o_last_seq,
    output logic             o_start_d,
    output logic             o_holding,
    output logic [      4:0] o_lead_next,
    output logic [SEQ_W-1:0] o_s_ahead
);

  localparam int unsigned LEAD_MIN = 2;
  localparam int unsigned HOLD_W = 18;

  // Frames after a transmit reset in which no handshake starts: the far
  // end may still repeat an answer to a request from before the reset, with
  // the same transaction number, for up to a round trip plus its give-up
  // time. The give-up time is the timeout plus 16.
  localparam int unsigned HOLD_EXTRA = 16;

  logic [  TF_W-1:0] tf_count_r;
  logic [  TF_W-1:0] tf_r;
  logic [       1:0] tf_seen_r;
  logic [ SEQ_W-1:0] last_seq_r;
  logic              start_d_r;
  logic [HOLD_W-1:0] frames_r;
  logic [HOLD_W-1:0] hold_limit_r;
  logic              holding_r;
  logic [       3:0] lead_r;
  logic [       4:0] lead_next_r;
  logic [ SEQ_W-1:0] s_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tf_count_r   <= '0;
      tf_r         <= '1;
      tf_seen_r    <= '0;
      last_seq_r   <= '0;
      start_d_r    <= 1'b0;
      frames_r     <= '0;
      hold_limit_r <= '0;
      holding_r    <= 1'b1;
      lead_r       <= 4'(LEAD_MIN);
      lead_next_r  <= 5'(LEAD_MIN + 1);
      s_ahead_r    <= '0;
    end else begin
      hold_limit_r <= {1'b0, i_timeout, 1'b0} + HOLD_W'(HOLD_EXTRA);
      holding_r <= frames_r < hold_limit_r;
      lead_r <= (i_switch_lead < 4'(LEAD_MIN)) ? 4'(LEAD_MIN) : i_switch_lead;
      lead_next_r <= 5'(lead_r) + 5'd1;
      s_ahead_r <= last_seq_r + SEQ_W'(lead_next_r);
      start_d_r <= i_frame_start;

      if (i_frame_start) begin
        tf_count_r <= TF_W'(1);
        if (tf_seen_r != 2'd0) tf_r <= tf_count_r;
        if (tf_seen_r != 2'd2) tf_seen_r <= tf_seen_r + 1'b1;
        last_seq_r <= i_frame_seq;
        if (frames_r != '1) frames_r <= frames_r + 1'b1;
      end else if (tf_count_r != '1) begin
        tf_count_r <= tf_count_r + 1'b1;
      end
    end
  end

  assign o_tf = tf_r;
  assign o_tf_valid = tf_seen_r == 2'd2;
  assign o_last_seq = last_seq_r;
  assign o_start_d = start_d_r;
  assign o_holding = holding_r;
  assign o_lead_next = lead_next_r;
  assign o_s_ahead = s_ahead_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Registers may start at random values, so the checks wait for a clock
  // edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // Edges since the reset was last released, saturating. A disable iff reads the
  // value after this edge, so a check that looks back n edges waits while it is n or less.
  logic [1:0] since_reset_r;

  initial since_reset_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || !reset_seen_r) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  // Frame starts are at least a frame of 16 words apart
  property p_frame_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      i_frame_start |=> !i_frame_start [* 7];
  endproperty
  a_frame_spacing :
  assume property (p_frame_spacing);
`endif

endmodule
