// Flop FIFO with registered output flags and a fill count
module bl_fifo_flop #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count
);

  logic [  WIDTH-1:0] mem      [DEPTH];
  logic [ ADDR_W-1:0] wr_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               do_push;
  logic               do_pop;

  assign do_push = i_push & (~o_full | i_pop);
  assign do_pop  = i_pop & ~o_empty;

  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    if (32'(ptr) == DEPTH - 1) return '0;
    return ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (do_push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (do_pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      case ({
        do_push, do_pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: count_r <= count_r;
      endcase
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (do_push) mem[wr_ptr_r] <= i_data;
  end

  assign o_data  = mem[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_count = count_r;

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_push |-> (!o_full || i_pop);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_pop |-> !o_empty;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow);
`endif

endmodule
