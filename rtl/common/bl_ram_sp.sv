// One-port RAM wrapper: read latency of one cycle, no write mask
module bl_ram_sp #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef BL_RAM_MACROS
  // Arrays over 4,096 bits whose shape tiles onto the ASAP7 fakeram macros
  localparam int unsigned MACRO_W = 256;
  localparam bit USE_MACRO_256 = (WIDTH * DEPTH > 4096) && (WIDTH % MACRO_W == 0) &&
                                 (DEPTH % 256 == 0);
  localparam bit USE_MACRO_64 = (WIDTH * DEPTH > 4096) && (WIDTH % MACRO_W == 0) &&
                                (DEPTH == 64 || DEPTH == 128);

  if (USE_MACRO_256) begin : g_macro_256
    localparam int unsigned COLS = WIDTH / MACRO_W;
    localparam int unsigned BANKS = DEPTH / 256;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [BANKS-1:0][WIDTH-1:0] bank_rdata;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_hit;
      if (BANKS > 1) begin : g_dec
        assign bank_hit = (i_addr[ADDR_W-1:8] == BANK_W'(b));
      end else begin : g_one
        assign bank_hit = 1'b1;
      end
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en & bank_hit),
            .we_in  (i_we),
            .addr_in(i_addr[7:0]),
            .wd_in  (i_wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (bank_rdata[b][c*MACRO_W+:MACRO_W])
        );
      end
    end

    if (BANKS > 1) begin : g_sel
      logic [BANK_W-1:0] bank_sel_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) bank_sel_r <= i_addr[ADDR_W-1:8];
      end
      assign o_rdata = bank_rdata[bank_sel_r];
    end else begin : g_nosel
      assign o_rdata = bank_rdata[0];
    end
  end else if (USE_MACRO_64) begin : g_macro_64
    localparam int unsigned COLS = WIDTH / MACRO_W;
    localparam int unsigned BANKS = DEPTH / 64;

    logic [BANKS-1:0][WIDTH-1:0] bank_rdata;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_hit;
      if (BANKS > 1) begin : g_dec
        assign bank_hit = (i_addr[ADDR_W-1] == 1'(b));
      end else begin : g_one
        assign bank_hit = 1'b1;
      end
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en & bank_hit),
            .we_in  (i_we),
            .addr_in(i_addr[5:0]),
            .wd_in  (i_wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (bank_rdata[b][c*MACRO_W+:MACRO_W])
        );
      end
    end

    if (BANKS > 1) begin : g_sel
      logic bank_sel_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) bank_sel_r <= i_addr[ADDR_W-1];
      end
      assign o_rdata = bank_rdata[bank_sel_r];
    end else begin : g_nosel
      assign o_rdata = bank_rdata[0];
    end
  end else begin : g_flops
    if (WIDTH * DEPTH > 4096) begin : g_no_macro
      $error("bl_ram_sp: %0d words of %0d bits fit no fakeram macro", DEPTH, WIDTH);
    end

    bl_ram_flops #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_flops (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end
`else
  bl_ram_flops #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_flops (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );
`endif

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "bl_ram_sp: DEPTH must be at least 2");
  end

  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range);
`endif

endmodule
