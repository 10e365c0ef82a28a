// Time-of-day configuration of the register block. TOD_CTRL and TOD_ASYM0 to TOD_ASYM7 follow
// the eleven older configuration registers at indices 11 to 19 and take the same shadow write
// and commit, and the register block ORs their read views into its own. The words of paths at
// or above NUM_PATHS read zero and ignore writes.
module bl_csr_pm_tod
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned CFG_INDEX_W = 5
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_write,
    input  logic     [CFG_INDEX_W-1:0] i_index,
    input  logic     [           31:0] i_byte_mask,
    input  logic     [           31:0] i_wdata,
    input  logic                       i_commit,
    output logic     [           31:0] o_shadow_value,
    output logic     [           31:0] o_active_value,
    output tod_cfg_t                   o_cfg
);

  localparam int unsigned DATA_W = 32;
  localparam logic [CFG_INDEX_W-1:0] CFG_TOD_CTRL = CFG_INDEX_W'(11);
  localparam logic [CFG_INDEX_W-1:0] CFG_TOD_ASYM0 = CFG_INDEX_W'(12);
  localparam int unsigned TOD_PATH_LSB = 8;

  function automatic logic [DATA_W-1:0] tod_read(input tod_cfg_t cfg,
                                                 input logic [CFG_INDEX_W-1:0] index);
    logic [DATA_W-1:0] value;
    value = '0;
    if (index == CFG_TOD_CTRL) begin
      value[0] = cfg.tod_en;
      value[TOD_PATH_LSB+:PATH_IDX_W] = cfg.tod_path;
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (index == CFG_TOD_ASYM0 + CFG_INDEX_W'(p)) value = cfg.tod_asym[p];
    end
    return value;
  endfunction

  function automatic tod_cfg_t tod_write(input tod_cfg_t cfg, input logic [CFG_INDEX_W-1:0] index,
                                         input logic [DATA_W-1:0] value);
    tod_cfg_t result;
    result = cfg;
    if (index == CFG_TOD_CTRL) begin
      result.tod_en   = value[0];
      result.tod_path = value[TOD_PATH_LSB+:PATH_IDX_W];
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (index == CFG_TOD_ASYM0 + CFG_INDEX_W'(p)) result.tod_asym[p] = value;
    end
    return result;
  endfunction

  tod_cfg_t              shadow_r;
  tod_cfg_t              active_r;
  logic     [DATA_W-1:0] shadow_view;

  // Byte strobes merge into what the shadow register holds
  assign shadow_view = tod_read(shadow_r, i_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      active_r <= '0;
    end else begin
      if (i_write) begin
        shadow_r <=
            tod_write(shadow_r, i_index, (shadow_view & ~i_byte_mask) | (i_wdata & i_byte_mask));
      end
      if (i_commit) active_r <= shadow_r;
    end
  end

  assign o_shadow_value = shadow_view;
  assign o_active_value = tod_read(active_r, i_index);
  assign o_cfg          = active_r;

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

  // Absent paths keep a zero asymmetry in both sets
  for (genvar p = NUM_PATHS; p < MAX_PATHS; p++) begin : g_absent
    a_absent_asym_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      shadow_r.tod_asym[p] == '0 && active_r.tod_asym[p] == '0);
  end

  a_active_on_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) !i_commit |=> $stable(
      active_r
  ));
`endif

endmodule
