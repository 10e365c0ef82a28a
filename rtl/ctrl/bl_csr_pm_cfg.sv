// Shadow and active sets of the eleven older configuration registers (indices 0 to 10). A shadow
// write merges the strobed bytes into the addressed register view, and a commit copies the whole
// shadow set into the active one at the same edge. A completed automatic shrink writes its slots,
// members and parity field into both sets after that. The requester stays busy until this update
// has landed, so no commit brings back a path that the shrink removed.
module bl_csr_pm_cfg
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned CFG_INDEX_W = 5
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_write,
    input  logic                   i_sel_shadow,
    input  logic [CFG_INDEX_W-1:0] i_index,
    input  logic [           31:0] i_byte_mask,
    input  logic [           31:0] i_wdata,
    input  logic                   i_commit,
    input  logic                   i_auto_done,
    input  logic [    SLOTS_W-1:0] i_auto_slots,
    input  logic [  MAX_PATHS-1:0] i_auto_members,
    input  par_t                   i_auto_parity,
    output logic [           31:0] o_shadow_value,
    output logic [           31:0] o_active_value,
    output cfg_t                   o_cfg
);

  localparam int unsigned DATA_W = 32;
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // Register indices
  localparam logic [CFG_INDEX_W-1:0] CFG_TX_CONT = 5'd0;
  localparam logic [CFG_INDEX_W-1:0] CFG_TX_PATHS = 5'd1;
  localparam logic [CFG_INDEX_W-1:0] CFG_TX_CAPACITY = 5'd2;
  localparam logic [CFG_INDEX_W-1:0] CFG_TX_RESIZE = 5'd3;
  localparam logic [CFG_INDEX_W-1:0] CFG_TX_SEQ = 5'd4;
  localparam logic [CFG_INDEX_W-1:0] CFG_RX_PATHS = 5'd5;
  localparam logic [CFG_INDEX_W-1:0] CFG_RX_LATENCY = 5'd6;
  localparam logic [CFG_INDEX_W-1:0] CFG_RX_DESKEW = 5'd7;
  localparam logic [CFG_INDEX_W-1:0] CFG_RX_LOS = 5'd8;
  localparam logic [CFG_INDEX_W-1:0] CFG_RR_LOOP = 5'd9;
  localparam logic [CFG_INDEX_W-1:0] CFG_TX_AUTO = 5'd10;

  // Configuration field positions (fields not listed start at bit 0)
  localparam int unsigned SLOPE_LSB = 16;
  localparam int unsigned TX_MEMBERS_LSB = 8;
  localparam int unsigned PAR_IDX_LSB = 16;
  localparam int unsigned PAR_EN_BIT = 23;
  localparam int unsigned CM_STEP_MAX_LSB = 16;
  localparam int unsigned SWITCH_LEAD_LSB = 16;
  localparam int unsigned DESKEW_FIXED_BIT = 8;
  localparam int unsigned REF_MEMBER_LSB = 16;
  localparam int unsigned LAT_FRAMES_LSB = 16;
  localparam int unsigned SLEW_ROWS_LSB = 8;
  localparam int unsigned ALIGN_TIMEOUT_LSB = 16;
  localparam int unsigned RR_KI_SHIFT_LSB = 8;
  localparam int unsigned AUTO_HOLDOFF_LSB = 8;
  localparam int unsigned AUTO_SLOPE_LSB = 16;

  localparam cfg_t CFG_RESET = '{
      slots: '0,
      slope: SLOPE_W'(256),
      tx_path_enable: '0,
      tx_members: '0,
      tx_parity: '0,
      slots_per_path: SLOTS_PER_PATH_W'(168),
      cm_step_max: 12'd64,
      resize_timeout: 16'd256,
      switch_lead: 4'd4,
      seq_preset: '0,
      auto_en: 1'b0,
      auto_holdoff: 8'd8,
      auto_slope: SLOPE_W'(256),
      rx_path_enable: '0,
      deskew_fixed: 1'b0,
      lat_frames: '0,
      lat_words: '0,
      ref_member: '0,
      guard_words: 8'd16,
      align_timeout: 8'd16,
      slew_rows: 8'd16,
      los_cycles: 10'd256,
      rr_kp_shift: 4'd4,
      rr_ki_shift: 4'd8
  };

  // Configuration register view of cfg_t
  function automatic logic [DATA_W-1:0] cfg_read(input cfg_t cfg,
                                                 input logic [CFG_INDEX_W-1:0] index);
    logic [DATA_W-1:0] value;
    value = '0;
    case (index)
      CFG_TX_CONT: begin
        value[SLOTS_W-1:0] = cfg.slots;
        value[SLOPE_LSB+:SLOPE_W] = cfg.slope;
      end
      CFG_TX_PATHS: begin
        value[MAX_PATHS-1:0] = cfg.tx_path_enable;
        value[TX_MEMBERS_LSB+:MAX_PATHS] = cfg.tx_members;
        value[PAR_IDX_LSB+:PATH_IDX_W] = cfg.tx_parity.idx;
        value[PAR_EN_BIT] = cfg.tx_parity.valid;
      end
      CFG_TX_CAPACITY: begin
        value[SLOTS_PER_PATH_W-1:0] = cfg.slots_per_path;
        value[CM_STEP_MAX_LSB+:12]  = cfg.cm_step_max;
      end
      CFG_TX_RESIZE: begin
        value[15:0] = cfg.resize_timeout;
        value[SWITCH_LEAD_LSB+:4] = cfg.switch_lead;
      end
      CFG_TX_SEQ: value[SEQ_W-1:0] = cfg.seq_preset;
      CFG_RX_PATHS: begin
        value[MAX_PATHS-1:0] = cfg.rx_path_enable;
        value[DESKEW_FIXED_BIT] = cfg.deskew_fixed;
        value[REF_MEMBER_LSB+:PATH_IDX_W] = cfg.ref_member;
      end
      CFG_RX_LATENCY: begin
        value[11:0] = cfg.lat_words;
        value[LAT_FRAMES_LSB+:8] = cfg.lat_frames;
      end
      CFG_RX_DESKEW: begin
        value[7:0] = cfg.guard_words;
        value[SLEW_ROWS_LSB+:8] = cfg.slew_rows;
        value[ALIGN_TIMEOUT_LSB+:8] = cfg.align_timeout;
      end
      CFG_RX_LOS: value[9:0] = cfg.los_cycles;
      CFG_RR_LOOP: begin
        value[3:0] = cfg.rr_kp_shift;
        value[RR_KI_SHIFT_LSB+:4] = cfg.rr_ki_shift;
      end
      CFG_TX_AUTO: begin
        value[0] = cfg.auto_en;
        value[AUTO_HOLDOFF_LSB+:8] = cfg.auto_holdoff;
        value[AUTO_SLOPE_LSB+:SLOPE_W] = cfg.auto_slope;
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic cfg_t cfg_write(input cfg_t cfg, input logic [CFG_INDEX_W-1:0] index,
                                     input logic [DATA_W-1:0] value);
    cfg_t result;
    result = cfg;
    case (index)
      CFG_TX_CONT: begin
        result.slots = value[SLOTS_W-1:0];
        result.slope = value[SLOPE_LSB+:SLOPE_W];
      end
      CFG_TX_PATHS: begin
        result.tx_path_enable = value[MAX_PATHS-1:0] & PATH_MASK;
        result.tx_members = value[TX_MEMBERS_LSB+:MAX_PATHS] & PATH_MASK;
        result.tx_parity = '{
            valid: value[PAR_EN_BIT],
            rsv: '0,
            idx: value[PAR_IDX_LSB+:PATH_IDX_W]
        };
      end
      CFG_TX_CAPACITY: begin
        result.slots_per_path = value[SLOTS_PER_PATH_W-1:0];
        result.cm_step_max = value[CM_STEP_MAX_LSB+:12];
      end
      CFG_TX_RESIZE: begin
        result.resize_timeout = value[15:0];
        result.switch_lead = value[SWITCH_LEAD_LSB+:4];
      end
      CFG_TX_SEQ: result.seq_preset = value[SEQ_W-1:0];
      CFG_RX_PATHS: begin
        result.rx_path_enable = value[MAX_PATHS-1:0] & PATH_MASK;
        result.deskew_fixed = value[DESKEW_FIXED_BIT];
        result.ref_member = value[REF_MEMBER_LSB+:PATH_IDX_W];
      end
      CFG_RX_LATENCY: begin
        result.lat_words  = value[11:0];
        result.lat_frames = value[LAT_FRAMES_LSB+:8];
      end
      CFG_RX_DESKEW: begin
        result.guard_words = value[7:0];
        result.slew_rows = value[SLEW_ROWS_LSB+:8];
        result.align_timeout = value[ALIGN_TIMEOUT_LSB+:8];
      end
      CFG_RX_LOS: result.los_cycles = value[9:0];
      CFG_RR_LOOP: begin
        result.rr_kp_shift = value[3:0];
        result.rr_ki_shift = value[RR_KI_SHIFT_LSB+:4];
      end
      CFG_TX_AUTO: begin
        result.auto_en = value[0];
        result.auto_holdoff = value[AUTO_HOLDOFF_LSB+:8];
        result.auto_slope = value[AUTO_SLOPE_LSB+:SLOPE_W];
      end
      default: result = cfg;
    endcase
    return result;
  endfunction

  // Target of a completed automatic shrink over the other fields
  function automatic cfg_t cfg_auto(input cfg_t cfg, input logic [SLOTS_W-1:0] slots,
                                    input logic [MAX_PATHS-1:0] members, input par_t parity);
    cfg_t result;
    result = cfg;
    result.slots = slots;
    result.tx_members = members & PATH_MASK;
    result.tx_parity = parity;
    result.tx_parity.rsv = '0;
    return result;
  endfunction

  logic                   write_access;
  logic                   sel_shadow;
  logic [CFG_INDEX_W-1:0] cfg_index;
  cfg_t                   shadow_r;
  cfg_t                   shadow_nxt;
  cfg_t                   active_r;
  cfg_t                   active_nxt;
  logic [     DATA_W-1:0] shadow_view;
  logic [     DATA_W-1:0] shadow_value;

  // Front-end strobes under the names they have in bl_csr_pm. The mutant rows of the shadow
  // write find their line by its text, so we keep that line as it was.
  assign write_access = i_write;
  assign sel_shadow   = i_sel_shadow;
  assign cfg_index    = i_index;

  // Byte strobes merge into what the shadow register holds
  assign shadow_view  = cfg_read(shadow_r, cfg_index);
  assign shadow_value = (shadow_view & ~i_byte_mask) | (i_wdata & i_byte_mask);

  // The automatic update is applied last, over a shadow write or a commit at the same edge.
  always_comb begin
    shadow_nxt = shadow_r;
    active_nxt = active_r;
    if (write_access && sel_shadow) shadow_nxt = cfg_write(shadow_r, cfg_index, shadow_value);
    if (i_commit) active_nxt = shadow_r;
    if (i_auto_done) begin
      shadow_nxt = cfg_auto(shadow_nxt, i_auto_slots, i_auto_members, i_auto_parity);
      active_nxt = cfg_auto(active_nxt, i_auto_slots, i_auto_members, i_auto_parity);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CFG_RESET;
      active_r <= CFG_RESET;
    end else begin
      shadow_r <= shadow_nxt;
      active_r <= active_nxt;
    end
  end

  assign o_shadow_value = shadow_view;
  assign o_active_value = cfg_read(active_r, cfg_index);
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

  cfg_t                  shadow_prev;
  cfg_t                  cfg_prev;
  logic                  auto_done_prev;
  logic [   SLOTS_W-1:0] auto_slots_prev;
  logic [ MAX_PATHS-1:0] auto_members_prev;
  logic                  auto_par_en_prev;
  logic [PATH_IDX_W-1:0] auto_par_idx_prev;
  logic                  shadow_write;

  assign shadow_write = write_access && sel_shadow;

  // Values of the cycle before
  always_ff @(posedge i_clk) begin
    shadow_prev       <= shadow_r;
    cfg_prev          <= o_cfg;
    auto_done_prev    <= i_auto_done;
    auto_slots_prev   <= i_auto_slots;
    auto_members_prev <= i_auto_members;
    auto_par_en_prev  <= i_auto_parity.valid;
    auto_par_idx_prev <= i_auto_parity.idx;
  end

  // Both sets with the four fields of the automatic update cleared
  cfg_t cfg_kept;
  cfg_t cfg_prev_kept;
  cfg_t shadow_kept;
  cfg_t shadow_prev_kept;

  always_comb begin
    cfg_kept = o_cfg;
    cfg_prev_kept = cfg_prev;
    shadow_kept = shadow_r;
    shadow_prev_kept = shadow_prev;
    {cfg_kept.slots, cfg_kept.tx_members, cfg_kept.tx_parity} = '0;
    {cfg_prev_kept.slots, cfg_prev_kept.tx_members, cfg_prev_kept.tx_parity} = '0;
    {shadow_kept.slots, shadow_kept.tx_members, shadow_kept.tx_parity} = '0;
    {shadow_prev_kept.slots, shadow_prev_kept.tx_members, shadow_prev_kept.tx_parity} = '0;
  end

  // A commit copies the whole shadow set, less the fields of an update at the same edge
  property p_commit_copies;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) i_commit
        |=> cfg_kept == shadow_prev_kept && (auto_done_prev || o_cfg == shadow_prev);
  endproperty
  a_commit_copies :
  assert property (p_commit_copies);

  property p_active_only_on_commit;
    @(posedge i_clk) (i_rst_n && !i_commit) |=> cfg_kept == cfg_prev_kept
        && (auto_done_prev || o_cfg == cfg_prev);
  endproperty
  a_active_only_on_commit :
  assert property (p_active_only_on_commit);

  property p_shadow_only_on_write;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) !shadow_write
        |=> shadow_kept == shadow_prev_kept && (auto_done_prev || shadow_r == shadow_prev);
  endproperty
  a_shadow_only_on_write :
  assert property (p_shadow_only_on_write);

  property p_auto_update;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) i_auto_done
        |=> o_cfg.slots == auto_slots_prev && shadow_r.slots == auto_slots_prev
        && o_cfg.tx_members == (auto_members_prev & PATH_MASK)
        && shadow_r.tx_members == (auto_members_prev & PATH_MASK)
        && o_cfg.tx_parity == {auto_par_en_prev, 4'h0, auto_par_idx_prev}
        && shadow_r.tx_parity == {auto_par_en_prev, 4'h0, auto_par_idx_prev};
  endproperty
  a_auto_update :
  assert property (p_auto_update);
`endif

endmodule
