// Double-width buffer on one-port RAM with fixed alternate write and read slots.
// Each row holds two beats. A row write is taken at most every other cycle and
// waits in a holding register for the next write slot; a row read request is
// taken at most every other cycle and is issued in the next read slot, so a user
// that moves beat pairs gets one beat per cycle in each direction. A read asked
// for in a later cycle than a write to the same row returns the new data.
module bl_ram_2slot #(
    parameter  int unsigned WIDTH  = 1024,
    parameter  int unsigned DEPTH  = 512,
    localparam int unsigned ROW_W  = 2 * WIDTH,
    localparam int unsigned ROWS   = DEPTH / 2,
    localparam int unsigned ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // write port
    input  logic              i_wr_valid,
    input  logic [ROW_AW-1:0] i_wr_row,
    input  logic [ ROW_W-1:0] i_wr_data,
    // read port
    input  logic              i_rd_valid,
    input  logic [ROW_AW-1:0] i_rd_row,
    output logic              o_rd_valid,
    output logic [ ROW_W-1:0] o_rd_data
);

  logic              slot_write_r;
  logic              wr_pend_r;
  logic [ROW_AW-1:0] wr_row_r;
  logic [ ROW_W-1:0] wr_data_r;
  logic              rd_pend_r;
  logic [ROW_AW-1:0] rd_row_r;
  logic              rd_issue_r;
  logic              write_now;
  logic              read_now;
  logic              ram_en;
  logic [ROW_AW-1:0] ram_addr;

  // Slot phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_write_r <= 1'b1;
    else slot_write_r <= ~slot_write_r;
  end

  assign write_now = slot_write_r & wr_pend_r;
  assign read_now  = ~slot_write_r & rd_pend_r;

  // Holding registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pend_r  <= 1'b0;
      rd_pend_r  <= 1'b0;
      rd_issue_r <= 1'b0;
    end else begin
      wr_pend_r  <= i_wr_valid | (wr_pend_r & ~write_now);
      rd_pend_r  <= i_rd_valid | (rd_pend_r & ~read_now);
      rd_issue_r <= read_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_row_r <= '0;
      rd_row_r <= '0;
    end else begin
      if (i_wr_valid) wr_row_r <= i_wr_row;
      if (i_rd_valid) rd_row_r <= i_rd_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) wr_data_r <= i_wr_data;
  end

  // RAM
  assign ram_en   = write_now | read_now;
  assign ram_addr = write_now ? wr_row_r : rd_row_r;

  bl_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (write_now),
      .i_addr (ram_addr),
      .i_wdata(wr_data_r),
      .o_rdata(o_rd_data)
  );

  assign o_rd_valid = rd_issue_r;

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bl_ram_2slot: DEPTH must be a power of two of at least 4");
  end

  property p_write_not_lost;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      i_wr_valid |-> (!wr_pend_r || write_now);
  endproperty
  a_write_not_lost :
  assert property (p_write_not_lost);

  property p_read_not_lost;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      i_rd_valid |-> (!rd_pend_r || read_now);
  endproperty
  a_read_not_lost :
  assert property (p_read_not_lost);

  property p_slots_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) !(write_now && read_now);
  endproperty
  a_slots_exclusive :
  assert property (p_slots_exclusive);
`endif

endmodule
