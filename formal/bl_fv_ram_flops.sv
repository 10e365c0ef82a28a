// Proof model of the flop array behind bl_ram_sp, for the tagged harnesses
module bl_ram_flops #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Entities of the harnesses carry all that the proofs look at in their low
  // bits, with zeros above, so a row keeps only KEEP_BITS of every 128-bit
  // entity (one with FV_RAM_MARKER). With FV_RAM_REBUILD a row keeps the tag of its first entity alone
  // and rebuilds the others as the following tags (a path or marker bit above
  // a running count), and every write is checked to hold exactly that.
  localparam int unsigned CHUNK_W = 128;
`ifdef FV_RAM_REBUILD
  localparam int unsigned KEEP_BITS = 11;
`elsif FV_RAM_MARKER
  localparam int unsigned KEEP_BITS = 1;
`else
  localparam int unsigned KEEP_BITS = 2;
`endif
  localparam int unsigned COUNT_W = KEEP_BITS - 1;
  localparam int unsigned CHUNKS = (WIDTH % CHUNK_W == 0) ? WIDTH / CHUNK_W : 0;
`ifdef FV_RAM_REBUILD
  localparam int unsigned KEEP_W = (CHUNKS > 0) ? KEEP_BITS : WIDTH;
`else
  localparam int unsigned KEEP_W = (CHUNKS > 0) ? CHUNKS * KEEP_BITS : WIDTH;
`endif

  // FV_RAM_ROWS keeps fewer rows, which is exact while the user holds fewer
  // unread rows than that, as the harnesses' fill limits make sure.
`ifdef FV_RAM_ROWS
  localparam int unsigned ROWS = (DEPTH > `FV_RAM_ROWS) ? `FV_RAM_ROWS : DEPTH;
`else
  localparam int unsigned ROWS = DEPTH;
`endif
  localparam int unsigned ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [KEEP_W-1:0] mem        [ROWS];
  logic [KEEP_W-1:0] rdata_r;
  logic [KEEP_W-1:0] wdata_keep;
  logic              row_whole;

  if (CHUNKS == 0) begin : g_full
    assign wdata_keep = i_wdata;
    assign row_whole  = 1'b1;
    assign o_rdata    = rdata_r;
  end else begin : g_tagged
`ifdef FV_RAM_REBUILD
    assign wdata_keep = i_wdata[KEEP_BITS-1:0];

    always_comb begin
      row_whole = 1'b1;
      for (int c = 0; c < CHUNKS; c++) begin
        if (i_wdata[c*CHUNK_W+:KEEP_BITS] !=
            {i_wdata[KEEP_BITS-1], i_wdata[COUNT_W-1:0] + COUNT_W'(c)}) begin
          row_whole = 1'b0;
        end
      end
    end

    for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
      assign o_rdata[c*CHUNK_W+:CHUNK_W] = CHUNK_W'({
        rdata_r[KEEP_BITS-1], rdata_r[COUNT_W-1:0] + COUNT_W'(c)
      });
    end
`else
    assign row_whole = 1'b1;

    for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
      assign wdata_keep[c*KEEP_BITS+:KEEP_BITS] = i_wdata[c*CHUNK_W+:KEEP_BITS];
      assign o_rdata[c*CHUNK_W+:CHUNK_W] = CHUNK_W'(rdata_r[c*KEEP_BITS+:KEEP_BITS]);
    end
`endif
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[ROW_AW'(i_addr)] <= wdata_keep;
      else rdata_r <= mem[ROW_AW'(i_addr)];
    end
  end

  // The harnesses hold reset in the first cycle only, and a write in that
  // cycle comes from the free initial state, so it is not checked.
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (started_r && i_en && i_we) assert (row_whole);
  end
`endif

endmodule
