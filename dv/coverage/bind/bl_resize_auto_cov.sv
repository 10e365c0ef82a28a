// Cover points of the decision of the automatic shrink
module bl_resize_auto_cov #(
    parameter int unsigned NUM_PATHS = 8
) (
    input logic                                i_clk,
    input logic                                i_tx_rst_n,
    input logic                                i_rx_rst_n,
    input logic                                i_auto_en,
    input logic                                i_rx_frame,
    input bl_pkg::report_t                     i_rx_report,
    input logic                                i_rx_report_ok,
    input logic         [bl_pkg::MAX_PATHS-1:0] i_members,
    input logic                                o_taken,
    input logic                                o_set_aside
);
  import bl_pkg::*;

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // Either reset clears the decision. Nothing counts before the first reset edge, nor at the
  // edge after it.
  logic       rst;
  logic [1:0] reset_seen_r;
  logic       counting;

  assign rst = !i_tx_rst_n || !i_rx_rst_n;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (rst || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = !rst && reset_seen_r[1];

  // A report offered to the decision: auto_en set, a data member in force, the flag high
  logic offered;
  logic offered_rv_r;

  assign offered = i_auto_en && (i_members & BUILT) != '0 && i_rx_frame && i_rx_report_ok;

  always_ff @(posedge i_clk) offered_rv_r <= !rst && offered && i_rx_report.rv;

  auto_report_set_aside: cover property (@(posedge i_clk) disable iff (!counting) o_set_aside);
  auto_report_rv_clear: cover property (@(posedge i_clk) disable iff (!counting)
      offered && !i_rx_report.rv);

  // With RV set, only an RT equal to that of the last report taken keeps it from being taken
  auto_report_rt_repeated: cover property (@(posedge i_clk) disable iff (!counting)
      offered_rv_r && !o_taken);
endmodule

bind bl_resize_auto bl_resize_auto_cov #(.NUM_PATHS(NUM_PATHS)) u_resize_auto_cov (.*);
