// Saturating 32-bit event counter of the register block
module bl_csr_pm_counter
  import bl_pkg::*;
#(
    parameter int unsigned WIDTH = CNT_W
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_event,
    input  logic             i_clear,
    output logic [WIDTH-1:0] o_count
);

  logic             event_r;
  logic [WIDTH-1:0] count_r;
  logic [WIDTH-1:0] count_nxt;
  logic             saturated;

  // Event pipeline
  // Events come from every unit of the block, so they get a flop of their own
  // before the increment.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= 1'b0;
    end else begin
      event_r <= i_event;
    end
  end

  // Increment, saturation and clear
  // A clear drops the registered event, which belongs to the cycle before the
  // clear, and the event of the clear cycle itself is counted in the next one.
  assign saturated = &count_r;

  always_comb begin
    count_nxt = count_r;
    if (i_clear) begin
      count_nxt = '0;
    end else if (event_r && !saturated) begin
      count_nxt = count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Reads take the next value, which holds every event up to the cycle before.
  assign o_count = count_nxt;

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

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

  logic [WIDTH-1:0] count_prev;

  always_ff @(posedge i_clk) count_prev <= count_r;

  property p_counts_one;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      (i_rst_n && event_r && !i_clear && !saturated)
        |=> count_r == count_prev + 1'b1;
  endproperty
  a_counts_one :
  assert property (p_counts_one);

  property p_holds;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) (i_rst_n && !event_r && !i_clear)
        |=> count_r == count_prev;
  endproperty
  a_holds :
  assert property (p_holds);

  property p_saturates;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      (i_rst_n && saturated && !i_clear) |=> &count_r;
  endproperty
  a_saturates :
  assert property (p_saturates);

  property p_clears;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) (i_rst_n && i_clear) |=> count_r == '0;
  endproperty
  a_clears :
  assert property (p_clears);
`endif

endmodule
