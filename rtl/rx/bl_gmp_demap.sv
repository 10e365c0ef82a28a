// Sigma-delta demapper. At the first payload row of a frame we build the multiples
// k x Cm mod P by doubling while the rows wait in a short delay line, then mark the data
// lanes of each row with one add and one conditional subtraction per lane, exactly as the
// mapper places them. The data entities are packed into 1,024-bit beats in container order
// and queued in the demap FIFO, which the rate recovery reads at the container rate.
module bl_gmp_demap
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_pay_valid,
    input  logic                                   i_pay_first,
    input  logic [    NUM_PATHS-1:0][ENTITY_W-1:0] i_pay_data,
    input  logic [    NUM_PATHS-1:0]               i_pay_err,
    input  jc_t                                    i_pay_jc,
    input  logic                                   i_pay_jc_lost,
    input  logic                                   i_rd_en,
    output logic                                   o_beat_valid,
    output logic [       BEAT_W-1:0]               o_beat_data,
    output logic [BEAT_ENTITIES-1:0]               o_beat_err,
    output logic [             15:0]               o_fill,
    output logic                                   o_frame,
    output logic [         CM_W-1:0]               o_frame_cm,
    output logic                                   o_frame_lost,
    output logic                                   o_evt_overflow,
    output logic                                   o_evt_underflow
);

  localparam int unsigned PAY_ROWS = FRAME_WORDS - OH_WORDS;
  localparam int unsigned P_MAX = PAY_ROWS * NUM_PATHS;
  localparam int unsigned TAB_STAGES = $clog2(NUM_PATHS);
  localparam int unsigned SUM_W = CM_W + 2;
  localparam int unsigned NA_W = 4;
  localparam int unsigned ACC_W = 3;
  localparam int unsigned DEMAP_BEATS = demap_fifo_beats(FRAME_WORDS);

  typedef logic [CM_W-1:0] val_t;
  typedef logic signed [SUM_W-1:0] sval_t;

  // (a + b) mod P for a, b < P, from b and bn = b - P
  function automatic val_t mod_add(input val_t a, input val_t b, input sval_t bn);
    sval_t over;
    over = sval_t'(a) + bn;
    if (over < 0) return a + b;
    return over[CM_W-1:0];
  endfunction

  // (a + b) mod P - P, the companion of mod_add
  function automatic sval_t mod_add_neg(input val_t a, input sval_t an, input sval_t bn);
    sval_t over;
    over = sval_t'(a) + bn;
    if (over < 0) return over;
    return an + bn;
  endfunction

  function automatic logic [NA_W-1:0] count_ones(input logic [NUM_PATHS-1:0] bits);
    logic [NA_W-1:0] count;
    count = '0;
    for (int i = 0; i < NUM_PATHS; i++) count = count + NA_W'(bits[i]);
    return count;
  endfunction

  function automatic val_t payload_of(input logic [NA_W-1:0] na);
    val_t p;
    p = '0;
    for (int i = 1; i <= NUM_PATHS; i++) begin
      if (na == NA_W'(i)) p = val_t'(i * PAY_ROWS);
    end
    return p;
  endfunction

  // Frame setup
  jc_t                                                      jc_prev_r;
  jc_t                                                      jc_use;
  logic  [      NUM_PATHS-1:0]                              mask_use;
  logic  [           NA_W-1:0]                              na_use;
  val_t                                                     p_use;
  sval_t                                                    cm_minus_p;
  logic                                                     cm_over;
  logic                                                     setup_tok;

  // Multiples table, one register set per doubling stage
  logic  [       TAB_STAGES:0]                              st_tok_r;
  logic  [       TAB_STAGES:0][     CM_W-1:0]               st_cm_r;
  logic  [       TAB_STAGES:0][     NA_W-1:0]               st_na_r;
  logic  [       TAB_STAGES:0]                              st_lost_r;
  val_t                                                     tab_m_r      [TAB_STAGES+1] [NUM_PATHS];
  sval_t                                                    tab_mn_r     [TAB_STAGES+1] [NUM_PATHS];

  // Row delay line
  logic  [       TAB_STAGES:0]                              dl_valid_r;
  logic  [       TAB_STAGES:0]                              dl_first_r;
  logic  [       TAB_STAGES:0][NUM_PATHS-1:0][ENTITY_W-1:0] dl_data_r;
  logic  [       TAB_STAGES:0][NUM_PATHS-1:0]               dl_err_r;

  // Lane values
  logic                                                     row_in;
  logic                                                     row_first;
  logic                                                     frame_open_r;
  val_t                                                     base_r;
  sval_t                                                    base_neg_r;
  val_t                                                     step_r;
  sval_t                                                    step_neg_r;
  val_t                                                     lane_val     [   NUM_PATHS];
  val_t                                                     base_nxt;
  sval_t                                                    base_neg_nxt;

  logic                                                     mk_valid_r;
  logic                                                     mk_first_r;
  val_t                                                     mk_val_r     [   NUM_PATHS];
  logic  [      NUM_PATHS-1:0][ ENTITY_W-1:0]               mk_data_r;
  logic  [      NUM_PATHS-1:0]                              mk_err_r;
  val_t                                                     f_cm_r;
  logic  [           NA_W-1:0]                              f_na_r;
  logic                                                     f_lost_r;

  // Data mask and compaction
  logic                                                     cp_valid_r;
  logic                                                     cp_first_r;
  logic  [      NUM_PATHS-1:0]                              cp_mask_r;
  logic  [      NUM_PATHS-1:0][ ENTITY_W-1:0]               cp_data_r;
  logic  [      NUM_PATHS-1:0]                              cp_err_r;
  logic  [      NUM_PATHS-1:0][     NA_W-1:0]               cp_rank;
  logic  [      NUM_PATHS-1:0][ ENTITY_W-1:0]               cp_pack;
  logic  [      NUM_PATHS-1:0]                              cp_pack_err;

  logic                                                     pk_valid_r;
  logic  [           NA_W-1:0]                              pk_cnt_r;
  logic  [      NUM_PATHS-1:0][ ENTITY_W-1:0]               pk_data_r;
  logic  [      NUM_PATHS-1:0]                              pk_err_r;

  // Beat assembly
  logic  [  BEAT_ENTITIES-1:0][ ENTITY_W-1:0]               acc_data_r;
  logic  [  BEAT_ENTITIES-1:0]                              acc_err_r;
  logic  [          ACC_W-1:0]                              acc_cnt_r;
  logic  [2*BEAT_ENTITIES-1:0][ ENTITY_W-1:0]               win_data;
  logic  [2*BEAT_ENTITIES-1:0]                              win_err;
  logic  [          ACC_W+1:0]                              win_total;
  logic                                                     beat_valid_r;
  logic  [         BEAT_W-1:0]                              beat_data_r;
  logic  [  BEAT_ENTITIES-1:0]                              beat_err_r;

  // FIFO and fill
  logic                                                     pop_ok;
  logic                                                     drop;
  logic  [               15:0]                              fill_r;

  // ---------------------------------------------------------------------
  // Frame setup: JC in force, P and the first multiple
  // ---------------------------------------------------------------------
  assign setup_tok  = i_pay_valid & i_pay_first;
  assign jc_use     = i_pay_jc_lost ? jc_prev_r : i_pay_jc;
  assign mask_use   = jc_use.mask[NUM_PATHS-1:0];
  assign na_use     = count_ones(mask_use);
  assign p_use      = payload_of(na_use);
  assign cm_minus_p = sval_t'(jc_use.cm) - sval_t'(p_use);
  assign cm_over    = ~cm_minus_p[SUM_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) jc_prev_r <= '0;
    else if (setup_tok) jc_prev_r <= jc_use;
  end

  // A Cm above P cannot come from a good mapper; we clamp it to P so that the table stays
  // reduced, and the merge has already declared such a frame lost.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_tok_r[0]  <= 1'b0;
      st_cm_r[0]   <= '0;
      st_na_r[0]   <= '0;
      st_lost_r[0] <= 1'b0;
    end else begin
      st_tok_r[0] <= setup_tok;
      if (setup_tok) begin
        st_cm_r[0]   <= cm_over ? p_use : jc_use.cm;
        st_na_r[0]   <= na_use;
        st_lost_r[0] <= i_pay_jc_lost;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PATHS; k++) begin
        tab_m_r[0][k]  <= '0;
        tab_mn_r[0][k] <= '0;
      end
    end else if (setup_tok) begin
      tab_m_r[0][0]  <= cm_over ? '0 : jc_use.cm;
      tab_mn_r[0][0] <= cm_over ? -sval_t'(p_use) : cm_minus_p;
      for (int k = 1; k < NUM_PATHS; k++) begin
        tab_m_r[0][k]  <= '0;
        tab_mn_r[0][k] <= '0;
      end
    end
  end

  // Doubling: stage s holds the multiples 1 to 2^s
  for (genvar s = 1; s <= TAB_STAGES; s++) begin : g_double
    localparam int unsigned HALF = 2 ** (s - 1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        st_tok_r[s]  <= 1'b0;
        st_cm_r[s]   <= '0;
        st_na_r[s]   <= '0;
        st_lost_r[s] <= 1'b0;
      end else begin
        st_tok_r[s] <= st_tok_r[s-1];
        if (st_tok_r[s-1]) begin
          st_cm_r[s]   <= st_cm_r[s-1];
          st_na_r[s]   <= st_na_r[s-1];
          st_lost_r[s] <= st_lost_r[s-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int k = 0; k < NUM_PATHS; k++) begin
          tab_m_r[s][k]  <= '0;
          tab_mn_r[s][k] <= '0;
        end
      end else if (st_tok_r[s-1]) begin
        for (int k = 0; k < NUM_PATHS; k++) begin
          if (k < HALF) begin
            tab_m_r[s][k]  <= tab_m_r[s-1][k];
            tab_mn_r[s][k] <= tab_mn_r[s-1][k];
          end else if (k < 2 * HALF) begin
            tab_m_r[s][k] <= mod_add(
                tab_m_r[s-1][HALF-1], tab_m_r[s-1][k-HALF], tab_mn_r[s-1][k-HALF]
            );
            tab_mn_r[s][k] <= mod_add_neg(
                tab_m_r[s-1][HALF-1], tab_mn_r[s-1][HALF-1], tab_mn_r[s-1][k-HALF]
            );
          end else begin
            tab_m_r[s][k]  <= '0;
            tab_mn_r[s][k] <= '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Row delay line, as long as the table build
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_valid_r <= '0;
    end else begin
      dl_valid_r[0] <= i_pay_valid;
      for (int s = 1; s <= TAB_STAGES; s++) dl_valid_r[s] <= dl_valid_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_first_r <= '0;
      dl_err_r   <= '0;
    end else begin
      dl_first_r[0] <= i_pay_first;
      dl_err_r[0]   <= i_pay_err;
      for (int s = 1; s <= TAB_STAGES; s++) begin
        dl_first_r[s] <= dl_first_r[s-1];
        dl_err_r[s]   <= dl_err_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dl_data_r[0] <= i_pay_data;
    for (int s = 1; s <= TAB_STAGES; s++) dl_data_r[s] <= dl_data_r[s-1];
  end

  // ---------------------------------------------------------------------
  // Lane values: ((row x Na + k + 1) x Cm) mod P
  // ---------------------------------------------------------------------
  // Rows before the first frame start since reset have no table and are dropped.
  assign row_first = dl_valid_r[TAB_STAGES] & dl_first_r[TAB_STAGES];
  assign row_in    = dl_valid_r[TAB_STAGES] & (dl_first_r[TAB_STAGES] | frame_open_r);

  always_comb begin
    for (int k = 0; k < NUM_PATHS; k++) begin
      if (row_first) lane_val[k] = tab_m_r[TAB_STAGES][k];
      else lane_val[k] = mod_add(base_r, tab_m_r[TAB_STAGES][k], tab_mn_r[TAB_STAGES][k]);
    end
  end

  // The row base moves by Na x Cm mod P, the table entry of multiple Na.
  always_comb begin
    base_nxt     = mod_add(base_r, step_r, step_neg_r);
    base_neg_nxt = mod_add_neg(base_r, base_neg_r, step_neg_r);
    if (row_first) begin
      base_nxt     = '0;
      base_neg_nxt = '0;
      for (int k = 0; k < NUM_PATHS; k++) begin
        if (st_na_r[TAB_STAGES] == NA_W'(k + 1)) begin
          base_nxt     = tab_m_r[TAB_STAGES][k];
          base_neg_nxt = tab_mn_r[TAB_STAGES][k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
      base_r       <= '0;
      base_neg_r   <= '0;
      step_r       <= '0;
      step_neg_r   <= '0;
      f_cm_r       <= '0;
      f_na_r       <= '0;
      f_lost_r     <= 1'b0;
      mk_valid_r   <= 1'b0;
    end else begin
      mk_valid_r <= row_in;
      if (row_first) begin
        frame_open_r <= 1'b1;
        step_r       <= base_nxt;
        step_neg_r   <= base_neg_nxt;
        f_cm_r       <= st_cm_r[TAB_STAGES];
        f_na_r       <= st_na_r[TAB_STAGES];
        f_lost_r     <= st_lost_r[TAB_STAGES];
      end
      if (row_in) begin
        base_r     <= base_nxt;
        base_neg_r <= base_neg_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mk_first_r <= 1'b0;
      mk_err_r   <= '0;
      for (int k = 0; k < NUM_PATHS; k++) mk_val_r[k] <= '0;
    end else if (row_in) begin
      mk_first_r <= row_first;
      mk_val_r   <= lane_val;
      mk_err_r   <= dl_err_r[TAB_STAGES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_in) mk_data_r <= dl_data_r[TAB_STAGES];
  end

  // ---------------------------------------------------------------------
  // Data mask
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cp_valid_r <= 1'b0;
    else cp_valid_r <= mk_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_mask_r  <= '0;
      cp_err_r   <= '0;
      cp_first_r <= 1'b0;
    end else if (mk_valid_r) begin
      for (int k = 0; k < NUM_PATHS; k++) begin
        cp_mask_r[k] <= (NA_W'(k) < f_na_r) && (mk_val_r[k] < f_cm_r);
        cp_err_r[k]  <= mk_err_r[k] | f_lost_r;
      end
      cp_first_r <= mk_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mk_valid_r) cp_data_r <= mk_data_r;
  end

  // ---------------------------------------------------------------------
  // Compaction: the data lanes of a row to the low positions, in lane order
  // ---------------------------------------------------------------------
  always_comb begin
    logic [NA_W-1:0] rank;
    rank = '0;
    for (int k = 0; k < NUM_PATHS; k++) begin
      cp_rank[k] = rank;
      rank       = rank + NA_W'(cp_mask_r[k]);
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PATHS; i++) begin
      cp_pack[i]     = '0;
      cp_pack_err[i] = 1'b0;
      for (int k = i; k < NUM_PATHS; k++) begin
        if (cp_mask_r[k] && cp_rank[k] == NA_W'(i)) begin
          cp_pack[i]     = cp_pack[i] | cp_data_r[k];
          cp_pack_err[i] = cp_pack_err[i] | cp_err_r[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pk_valid_r <= 1'b0;
      pk_cnt_r   <= '0;
    end else begin
      pk_valid_r <= cp_valid_r;
      pk_cnt_r   <= cp_valid_r ? count_ones(cp_mask_r) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pk_err_r <= '0;
    else if (cp_valid_r) pk_err_r <= cp_pack_err;
  end

  always_ff @(posedge i_clk) begin
    if (cp_valid_r) pk_data_r <= cp_pack;
  end

  // ---------------------------------------------------------------------
  // Beat assembly: append the packed entities behind the partial beat
  // ---------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < 2 * BEAT_ENTITIES; i++) begin
      win_data[i] = '0;
      win_err[i]  = 1'b0;
      if (i < BEAT_ENTITIES && (ACC_W + 1)'(i) < {1'b0, acc_cnt_r}) begin
        win_data[i] = acc_data_r[i%BEAT_ENTITIES];
        win_err[i]  = acc_err_r[i%BEAT_ENTITIES];
      end else begin
        for (int a = 0; a < BEAT_ENTITIES; a++) begin
          int slot;
          slot = i - a;
          if (acc_cnt_r == ACC_W'(a) && slot >= 0 && slot < NUM_PATHS) begin
            win_data[i] = pk_data_r[slot];
            win_err[i]  = pk_err_r[slot];
          end
        end
      end
    end
  end

  assign win_total = (ACC_W + 2)'(acc_cnt_r) + (ACC_W + 2)'(pk_cnt_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_cnt_r    <= '0;
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= pk_valid_r & win_total[ACC_W];
      if (pk_valid_r) acc_cnt_r <= win_total[ACC_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_err_r  <= '0;
      beat_err_r <= '0;
    end else if (pk_valid_r) begin
      if (win_total[ACC_W]) begin
        acc_err_r  <= win_err[2*BEAT_ENTITIES-1:BEAT_ENTITIES];
        beat_err_r <= win_err[BEAT_ENTITIES-1:0];
      end else begin
        acc_err_r <= win_err[BEAT_ENTITIES-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pk_valid_r) begin
      if (win_total[ACC_W]) begin
        acc_data_r  <= win_data[2*BEAT_ENTITIES-1:BEAT_ENTITIES];
        beat_data_r <= win_data[BEAT_ENTITIES-1:0];
      end else begin
        acc_data_r <= win_data[BEAT_ENTITIES-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Demap FIFO
  // ---------------------------------------------------------------------
  bl_gmp_demap_fifo #(
      .DEPTH(DEMAP_BEATS)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (beat_valid_r),
      .i_push_data (beat_data_r),
      .i_push_err  (beat_err_r),
      .i_pop       (i_rd_en),
      .o_pop_ok    (pop_ok),
      .o_drop      (drop),
      .o_beat_valid(o_beat_valid),
      .o_beat_data (o_beat_data),
      .o_beat_err  (o_beat_err)
  );

  // Fill in entities, counted from the partial beat on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_r <= '0;
    else
      fill_r <= fill_r + 16'(pk_valid_r ? pk_cnt_r : '0) - (pop_ok ? 16'd8 : 16'd0) -
          (drop ? 16'd16 : 16'd0);
  end

  // Frame report and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_overflow  <= 1'b0;
      o_evt_underflow <= 1'b0;
    end else begin
      o_evt_overflow  <= drop;
      o_evt_underflow <= i_rd_en & ~pop_ok;
    end
  end

  assign o_fill       = fill_r;
  assign o_frame      = st_tok_r[0];
  assign o_frame_cm   = st_cm_r[0];
  assign o_frame_lost = st_lost_r[0];

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  initial begin
    assert (NUM_PATHS == 1 || NUM_PATHS == 2 || NUM_PATHS == 4 || NUM_PATHS == 8)
    else $fatal(1, "bl_gmp_demap: NUM_PATHS must be 1, 2, 4 or 8");
    assert (P_MAX < 2 ** CM_W)
    else $fatal(1, "bl_gmp_demap: P does not fit the Cm field");
  end

  // Every frame that ran its full row count yielded exactly its Cm data entities.
  logic [CM_W-1:0] chk_rows_r;
  logic [CM_W-1:0] chk_data_r;
  logic [CM_W-1:0] chk_cm_r;
  logic            chk_open_r;
  logic [NA_W-1:0] chk_row_cnt;
  logic [NA_W-1:0] chk_row_na_r;
  logic [CM_W-1:0] chk_row_cm_r;

  assign chk_row_cnt = count_ones(cp_mask_r);

  // The frame values move on when the next frame's first row enters, which can be
  // while this row is still in the mask stage, so each row carries its own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_row_na_r <= '0;
      chk_row_cm_r <= '0;
    end else if (mk_valid_r) begin
      chk_row_na_r <= f_na_r;
      chk_row_cm_r <= f_cm_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_open_r <= 1'b0;
      chk_rows_r <= '0;
      chk_data_r <= '0;
      chk_cm_r   <= '0;
    end else if (cp_valid_r) begin
      if (cp_first_r) begin
        chk_open_r <= 1'b1;
        chk_rows_r <= 1;
        chk_data_r <= CM_W'(chk_row_cnt);
        chk_cm_r   <= chk_row_cm_r;
      end else begin
        chk_rows_r <= chk_rows_r + 1'b1;
        chk_data_r <= chk_data_r + CM_W'(chk_row_cnt);
      end
    end
  end

  property p_cm_entities;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (cp_valid_r && cp_first_r && chk_open_r && 32'(chk_rows_r) == PAY_ROWS)
      |-> chk_data_r == chk_cm_r;
  endproperty
  a_cm_entities :
  assert property (p_cm_entities);

  property p_row_data_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) cp_valid_r |-> (chk_row_cnt <= chk_row_na_r);
  endproperty
  a_row_data_bounded :
  assert property (p_row_data_bounded);

  property p_table_reduced;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      row_first |-> (st_cm_r[TAB_STAGES] <= payload_of(
        st_na_r[TAB_STAGES]
    ));
  endproperty
  a_table_reduced :
  assert property (p_table_reduced);

  // The fill equals the beats held from the assembly stage to the pair registers
  logic [31:0] chk_fifo_beats;
  assign chk_fifo_beats = 2 * 32'(u_fifo.rows_stored) + 32'(u_fifo.wr_half_r) +
                          32'(u_fifo.held_r) + 32'(beat_valid_r);

  property p_fill_exact;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      32'(fill_r) == 8 * chk_fifo_beats + 32'(acc_cnt_r);
  endproperty
  a_fill_exact :
  assert property (p_fill_exact);

  property p_table_ready;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) row_first |-> st_tok_r[TAB_STAGES];
  endproperty
  a_table_ready :
  assert property (p_table_ready);

  property p_first_with_valid;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_pay_first |-> i_pay_valid;
  endproperty
  a_first_with_valid :
  assert property (p_first_with_valid);
`endif

endmodule
