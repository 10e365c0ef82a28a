// Sigma-delta mapper. Container beats are held in pair rows of a one-port RAM
// and come back a pair at a time into a small stage and a 16-entity
// realignment buffer. For each queued JC we prepare k x Cm mod P for the lanes,
// so every row needs only one add and one conditional subtraction per lane to
// decide which lanes carry data. Rows leave in rank order with stuff in place.
module bl_gmp_map
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_cont_valid,
    input  logic [   BEAT_W-1:0]               i_cont_data,
    input  logic                               i_jc_load,
    input  jc_t                                i_jc,
    output logic                               o_row_valid,
    input  logic                               i_row_ready,
    output logic                               o_row_first,
    output logic [NUM_PATHS-1:0][ENTITY_W-1:0] o_row_data,
    output logic [         15:0]               o_gmp_fill,
    output logic                               o_evt_overflow,
    output logic                               o_evt_underflow
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned ROWS_PER_FRAME = FRAME_WORDS - OH_WORDS;
  localparam int unsigned ROW_W = $clog2(ROWS_PER_FRAME);
  localparam int unsigned LANES_W = $clog2(NUM_PATHS + 1);
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // The buffer is sized for the swing of the Cm loop in bl_gmp_ctl, which
  // holds the fill near 1,024 entities, half of the RAM.
  localparam int unsigned BUF_BEATS = 256;
  localparam int unsigned BUF_ROWS = BUF_BEATS / 2;
  localparam int unsigned BUF_AW = $clog2(BUF_ROWS);
  localparam int unsigned STAGE_BEATS = 4;
  localparam int unsigned ALIGN_SIZE = 2 * BEAT_ENTITIES;
  localparam int unsigned ALIGN_AW = $clog2(ALIGN_SIZE);

  // Sigma-delta sums reach 2P and Cm - 2P, so two bits above the Cm field
  localparam int unsigned VAL_W = CM_W + 2;

  typedef logic signed [VAL_W-1:0] val_t;

  function automatic logic [LANES_W-1:0] member_count(input logic [MAX_PATHS-1:0] mask);
    logic [LANES_W-1:0] count;
    count = '0;
    for (int p = 0; p < NUM_PATHS; p++) if (mask[p]) count = count + 1'b1;
    return count;
  endfunction

  // ---------------------------------------------------------------------
  // Write side: pair up beats, write pair rows
  // ---------------------------------------------------------------------
  logic                beat_held_r;
  logic [  BEAT_W-1:0] beat_hold_r;
  logic [  BUF_AW-1:0] wr_row_r;
  logic [  BUF_AW-1:0] rd_row_r;
  logic [    BUF_AW:0] rows_used_r;
  logic                buf_full;
  logic                beat_take;
  logic                ram_wr;
  logic                ram_rd;
  logic                ram_rd_valid;
  logic [2*BEAT_W-1:0] ram_rd_data;

  assign buf_full  = (rows_used_r == (BUF_AW + 1)'(BUF_ROWS));
  assign beat_take = i_cont_valid & ~buf_full;
  assign ram_wr    = beat_take & beat_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_held_r <= 1'b0;
      wr_row_r    <= '0;
      rows_used_r <= '0;
    end else begin
      if (beat_take) beat_held_r <= ~beat_held_r;
      if (ram_wr) wr_row_r <= wr_row_r + 1'b1;
      rows_used_r <= rows_used_r + (BUF_AW + 1)'(ram_wr) - (BUF_AW + 1)'(ram_rd);
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take && !beat_held_r) beat_hold_r <= i_cont_data;
  end

  bl_ram_2slot #(
      .WIDTH(BEAT_W),
      .DEPTH(BUF_BEATS)
  ) u_buf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(ram_wr),
      .i_wr_row  (wr_row_r),
      .i_wr_data ({i_cont_data, beat_hold_r}),
      .i_rd_valid(ram_rd),
      .i_rd_row  (rd_row_r),
      .o_rd_valid(ram_rd_valid),
      .o_rd_data (ram_rd_data)
  );

  // ---------------------------------------------------------------------
  // Read side: pairs into a four-beat stage
  // ---------------------------------------------------------------------
  logic [BEAT_W-1:0] stage_r       [STAGE_BEATS];
  logic [       1:0] stage_wr_r;
  logic [       1:0] stage_rd_r;
  logic [       2:0] stage_count_r;
  logic [       2:0] inflight_r;
  logic              rd_last_r;
  logic              stage_pop;
  logic              stage_ready;
  logic [BEAT_W-1:0] stage_head;
  logic [       3:0] stage_claim;

  // A read is asked for only when the stage has room for the pair once every
  // beat in flight has landed. The RAM takes a read every other cycle.
  assign stage_claim = 4'(stage_count_r) + 4'(inflight_r) - 4'(stage_pop);

  // A pair that lands on an empty stage passes its first beat straight on,
  // which saves the cycle that the four-beat stage cannot cover at full rate.
  assign stage_ready = (stage_count_r != '0) | ram_rd_valid;
  assign stage_head = (stage_count_r == '0) ? ram_rd_data[BEAT_W-1:0] : stage_r[stage_rd_r];
  assign ram_rd = ~rd_last_r & (rows_used_r != '0) & (stage_claim <= 4'(STAGE_BEATS - 2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_row_r      <= '0;
      rd_last_r     <= 1'b0;
      stage_wr_r    <= '0;
      stage_rd_r    <= '0;
      stage_count_r <= '0;
      inflight_r    <= '0;
    end else begin
      rd_last_r <= ram_rd;
      if (ram_rd) rd_row_r <= rd_row_r + 1'b1;
      if (ram_rd_valid) stage_wr_r <= stage_wr_r + 2'd2;
      if (stage_pop) stage_rd_r <= stage_rd_r + 1'b1;
      stage_count_r <= stage_count_r + (ram_rd_valid ? 3'd2 : 3'd0) - 3'(stage_pop);
      inflight_r    <= inflight_r + (ram_rd ? 3'd2 : 3'd0) - (ram_rd_valid ? 3'd2 : 3'd0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_rd_valid) begin
      stage_r[stage_wr_r]      <= ram_rd_data[BEAT_W-1:0];
      stage_r[stage_wr_r+2'd1] <= ram_rd_data[2*BEAT_W-1:BEAT_W];
    end
  end

  // ---------------------------------------------------------------------
  // JC queue and the multiples table of its head
  // ---------------------------------------------------------------------
  jc_t                  queue_r            [        2];
  logic [          1:0] queue_count_r;
  logic                 queue_pop;
  logic [     CM_W-1:0] head_cm;
  logic [MAX_PATHS-1:0] head_mask;

  logic                 table_busy_r;
  logic                 table_ready_r;
  logic [  LANES_W-1:0] table_index_r;
  logic [     CM_W-1:0] table_cm_r;
  logic [     CM_W-1:0] table_p_r;
  logic [  LANES_W-1:0] table_na_r;
  val_t                 table_cm_less_p_r;
  val_t                 table_cm_less_2p_r;
  val_t                 table_acc_r;
  logic                 table_calc_r;
  val_t                 next_mult_r        [NUM_PATHS];
  val_t                 next_less_r        [NUM_PATHS];
  val_t                 next_step_r;
  val_t                 next_step_less_r;
  logic                 table_start;
  logic [  LANES_W-1:0] head_na;
  val_t                 sum_plain;
  val_t                 sum_less_p;
  val_t                 sum_less_2p;
  logic                 sum_wraps;

  assign head_cm   = queue_r[0].cm;
  assign head_mask = queue_r[0].mask;
  assign head_na   = member_count(head_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r + 2'(i_jc_load) - 2'(queue_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r[0] <= '0;
      queue_r[1] <= '0;
    end else begin
      if (queue_pop) queue_r[0] <= queue_r[1];
      if (i_jc_load) begin
        if (queue_count_r == 2'd0 || (queue_count_r == 2'd1 && queue_pop)) queue_r[0] <= i_jc;
        else queue_r[1] <= i_jc;
      end
    end
  end

  // Table steps: latch Cm and P, form Cm - P and Cm - 2P, then one multiple
  // per cycle, then pick the row step for the member count.
  assign table_start = (queue_count_r != 2'd0) & ~table_busy_r & ~table_ready_r & ~queue_pop;

  assign sum_plain   = table_acc_r + val_t'(table_cm_r);
  assign sum_less_p  = table_acc_r + table_cm_less_p_r;
  assign sum_less_2p = table_acc_r + table_cm_less_2p_r;
  assign sum_wraps   = ~sum_less_p[VAL_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || queue_pop) begin
      table_busy_r  <= 1'b0;
      table_ready_r <= 1'b0;
      table_calc_r  <= 1'b0;
      table_index_r <= '0;
    end else if (table_start) begin
      table_busy_r  <= 1'b1;
      table_calc_r  <= 1'b0;
      table_index_r <= '0;
    end else if (table_busy_r) begin
      if (!table_calc_r) begin
        table_calc_r <= 1'b1;
      end else if (table_index_r == LANES_W'(NUM_PATHS)) begin
        table_busy_r  <= 1'b0;
        table_ready_r <= 1'b1;
      end else begin
        table_index_r <= table_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_cm_r         <= '0;
      table_na_r         <= '0;
      table_p_r          <= '0;
      table_acc_r        <= '0;
      table_cm_less_p_r  <= '0;
      table_cm_less_2p_r <= '0;
      next_step_r        <= '0;
      next_step_less_r   <= '0;
      for (int k = 0; k < NUM_PATHS; k++) begin
        next_mult_r[k] <= '0;
        next_less_r[k] <= '0;
      end
    end else if (table_start) begin
      table_cm_r  <= head_cm;
      table_na_r  <= head_na;
      table_p_r   <= CM_W'((32'(head_na) << WORD_W) - (32'(head_na) << 1));
      table_acc_r <= '0;
    end else if (table_busy_r && !table_calc_r) begin
      table_cm_less_p_r  <= val_t'(table_cm_r) - val_t'(table_p_r);
      table_cm_less_2p_r <= val_t'(table_cm_r) - (val_t'(table_p_r) <<< 1);
    end else if (table_busy_r && table_index_r != LANES_W'(NUM_PATHS)) begin
      table_acc_r <= sum_wraps ? sum_less_p : sum_plain;
      for (int k = 0; k < NUM_PATHS; k++) begin
        if (table_index_r == LANES_W'(k)) begin
          next_mult_r[k] <= sum_wraps ? sum_less_p : sum_plain;
          next_less_r[k] <= sum_wraps ? sum_less_2p : sum_less_p;
        end
      end
    end else if (table_busy_r) begin
      next_step_r      <= '0;
      next_step_less_r <= '0;
      for (int k = 0; k < NUM_PATHS; k++) begin
        if (table_na_r == LANES_W'(k + 1)) begin
          next_step_r      <= next_mult_r[k];
          next_step_less_r <= next_less_r[k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Row generator (stage 1): lane values of the row
  // ---------------------------------------------------------------------
  logic                           advance;
  logic [    ROW_W-1:0]           gen_row_r;
  val_t                           gen_base_r;
  val_t                           cur_mult_r      [NUM_PATHS];
  val_t                           cur_less_r      [NUM_PATHS];
  val_t                           cur_step_r;
  val_t                           cur_step_less_r;
  logic [     CM_W-1:0]           cur_cm_r;
  logic [  LANES_W-1:0]           cur_na_r;
  logic                           gen_first;
  logic                           gen_first_r;
  logic                           gen_last;
  logic                           gen_ok;
  logic                           gen_fire;
  val_t                           use_base;
  val_t                           use_step;
  val_t                           use_step_less;
  val_t                           base_plain;
  val_t                           base_less;
  logic [     CM_W-1:0]           use_cm;
  logic [  LANES_W-1:0]           use_na;
  val_t                           lane_plain      [NUM_PATHS];
  val_t                           lane_less       [NUM_PATHS];

  logic                           s1_valid_r;
  logic                           s1_first_r;
  logic [     CM_W-1:0]           s1_cm_r;
  logic [NUM_PATHS-1:0]           s1_active_r;
  logic [NUM_PATHS-1:0][CM_W-1:0] s1_value_r;

  assign gen_first     = gen_first_r;
  assign gen_last      = (gen_row_r == ROW_W'(ROWS_PER_FRAME - 1));
  assign gen_ok        = ~gen_first | table_ready_r;
  assign gen_fire      = advance & gen_ok;
  assign queue_pop     = gen_fire & gen_first;

  // Row 0 of a frame reads the prepared table directly, so the frame
  // boundary costs no cycle.
  assign use_base      = gen_first ? '0 : gen_base_r;
  assign use_step      = gen_first ? next_step_r : cur_step_r;
  assign use_step_less = gen_first ? next_step_less_r : cur_step_less_r;
  assign use_cm        = gen_first ? table_cm_r : cur_cm_r;
  assign use_na        = gen_first ? table_na_r : cur_na_r;
  assign base_plain    = use_base + use_step;
  assign base_less     = use_base + use_step_less;

  always_comb begin
    for (int k = 0; k < NUM_PATHS; k++) begin
      lane_plain[k] = use_base + (gen_first ? next_mult_r[k] : cur_mult_r[k]);
      lane_less[k]  = use_base + (gen_first ? next_less_r[k] : cur_less_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_row_r   <= '0;
      gen_first_r <= 1'b1;
      gen_base_r  <= '0;
      cur_cm_r    <= '0;
      cur_na_r    <= '0;
    end else if (gen_fire) begin
      gen_row_r   <= gen_last ? '0 : gen_row_r + 1'b1;
      gen_first_r <= gen_last;
      gen_base_r  <= base_less[VAL_W-1] ? base_plain : base_less;
      if (gen_first) begin
        cur_cm_r <= table_cm_r;
        cur_na_r <= table_na_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_step_r      <= '0;
      cur_step_less_r <= '0;
      for (int k = 0; k < NUM_PATHS; k++) begin
        cur_mult_r[k] <= '0;
        cur_less_r[k] <= '0;
      end
    end else if (queue_pop) begin
      cur_step_r      <= next_step_r;
      cur_step_less_r <= next_step_less_r;
      for (int k = 0; k < NUM_PATHS; k++) begin
        cur_mult_r[k] <= next_mult_r[k];
        cur_less_r[k] <= next_less_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= gen_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_first_r  <= 1'b0;
      s1_cm_r     <= '0;
      s1_active_r <= '0;
      s1_value_r  <= '0;
    end else if (gen_fire) begin
      s1_first_r <= gen_first;
      s1_cm_r    <= use_cm;
      for (int k = 0; k < NUM_PATHS; k++) begin
        s1_active_r[k] <= (LANES_W'(k) < use_na);
        s1_value_r[k]  <= lane_less[k][VAL_W-1] ? CM_W'(lane_plain[k]) : CM_W'(lane_less[k]);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stage 2: data flags, their prefix counts and the row's demand
  // ---------------------------------------------------------------------
  logic                               s2_valid_r;
  logic                               s2_first_r;
  logic [NUM_PATHS-1:0]               s2_data_r;
  logic [NUM_PATHS-1:0][ALIGN_AW-1:0] s2_prefix_r;
  logic [   ALIGN_AW:0]               s2_need_r;
  logic [NUM_PATHS-1:0]               s1_data;
  logic [NUM_PATHS-1:0][ALIGN_AW-1:0] s1_prefix;
  logic [   ALIGN_AW:0]               s1_need;

  always_comb begin
    s1_need = '0;
    for (int k = 0; k < NUM_PATHS; k++) begin
      s1_data[k]   = s1_active_r[k] & (s1_value_r[k] < s1_cm_r);
      s1_prefix[k] = ALIGN_AW'(s1_need);
      s1_need      = s1_need + (ALIGN_AW + 1)'(s1_data[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (advance) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_first_r  <= 1'b0;
      s2_data_r   <= '0;
      s2_prefix_r <= '0;
      s2_need_r   <= '0;
    end else if (advance && s1_valid_r) begin
      s2_first_r  <= s1_first_r;
      s2_data_r   <= s1_data;
      s2_prefix_r <= s1_prefix;
      s2_need_r   <= s1_need;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 3: take the data entities from the realignment buffer
  // ---------------------------------------------------------------------
  logic [ ENTITY_W-1:0]               align_r         [ALIGN_SIZE];
  logic [ ALIGN_AW-1:0]               align_rd_r;
  logic                               align_wr_half_r;
  logic [   ALIGN_AW:0]               align_count_r;
  logic                               row_fire;
  logic                               align_short;
  logic [   ALIGN_AW:0]               take_if_fire;
  logic [   ALIGN_AW:0]               take;
  logic                               room_if_fire;
  logic                               room_if_idle;

  logic                               out_valid_r;
  logic                               out_first_r;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] out_data_r;

  assign advance      = ~out_valid_r | i_row_ready;
  assign row_fire     = advance & s2_valid_r;

  // Both refill conditions come from registers so that the ready input only
  // selects between them.
  assign align_short  = (align_count_r < s2_need_r);
  assign take_if_fire = align_short ? align_count_r : s2_need_r;
  assign room_if_fire = ((align_count_r - take_if_fire) <= (ALIGN_AW + 1)'(BEAT_ENTITIES));
  assign room_if_idle = (align_count_r <= (ALIGN_AW + 1)'(BEAT_ENTITIES));
  assign take         = row_fire ? take_if_fire : '0;
  assign stage_pop    = stage_ready & (row_fire ? room_if_fire : room_if_idle);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_rd_r      <= '0;
      align_wr_half_r <= 1'b0;
      align_count_r   <= '0;
    end else begin
      align_rd_r    <= align_rd_r + ALIGN_AW'(take);
      align_count_r <= align_count_r - take + (stage_pop ? (ALIGN_AW + 1)'(BEAT_ENTITIES) : '0);
      if (stage_pop) align_wr_half_r <= ~align_wr_half_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_pop) begin
      for (int e = 0; e < BEAT_ENTITIES; e++) begin
        align_r[{align_wr_half_r, 3'(e)}] <= stage_head[e*ENTITY_W+:ENTITY_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= s2_valid_r;
    end
  end

  // A lane whose entity is missing goes out as stuff. That only happens on
  // underflow, which is counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_first_r <= 1'b0;
    else if (row_fire) out_first_r <= s2_first_r;
  end

  always_ff @(posedge i_clk) begin
    if (row_fire) begin
      for (int k = 0; k < NUM_PATHS; k++) begin
        if (s2_data_r[k] && ((ALIGN_AW + 1)'(s2_prefix_r[k]) < align_count_r)) begin
          out_data_r[k] <= align_r[align_rd_r+s2_prefix_r[k]];
        end else begin
          out_data_r[k] <= STUFF_ENTITY;
        end
      end
    end
  end

  assign o_row_valid = i_rst_n & out_valid_r;
  assign o_row_first = out_first_r;
  assign o_row_data  = out_data_r;

  // ---------------------------------------------------------------------
  // Fill and events
  // ---------------------------------------------------------------------
  logic [15:0] fill_r;
  logic        overflow_r;
  logic        underflow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r      <= '0;
      overflow_r  <= 1'b0;
      underflow_r <= 1'b0;
    end else begin
      fill_r <= 16'((32'(beat_held_r) + 2 * 32'(rows_used_r) + 32'(inflight_r) + 32'(stage_count_r))
                    * BEAT_ENTITIES + 32'(align_count_r));
      overflow_r <= i_cont_valid & buf_full;
      underflow_r <= row_fire & align_short;
    end
  end

  assign o_gmp_fill      = fill_r;
  assign o_evt_overflow  = overflow_r;
  assign o_evt_underflow = underflow_r;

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

  // Edges since the reset was last released, saturating. A disable iff reads the
  // value after this edge, so a check that looks back n edges waits while it is n or less.
  logic [1:0] since_reset_r;

  initial since_reset_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || !reset_seen_r) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  logic [CM_W-1:0] frame_data_count_r;
  logic [CM_W-1:0] frame_cm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_data_count_r <= '0;
      frame_cm_r         <= '0;
    end else if (advance && s1_valid_r) begin
      if (s1_first_r) begin
        frame_data_count_r <= CM_W'(s1_need);
        frame_cm_r         <= s1_cm_r;
      end else begin
        frame_data_count_r <= frame_data_count_r + CM_W'(s1_need);
      end
    end
  end

  initial begin
    assert (NUM_PATHS == 1 || NUM_PATHS == 2 || NUM_PATHS == 4 || NUM_PATHS == 8)
    else $fatal(1, "bl_gmp_map: NUM_PATHS must be 1, 2, 4 or 8");
    assert (FRAME_WORDS >= 16 && (FRAME_WORDS & (FRAME_WORDS - 1)) == 0)
    else $fatal(1, "bl_gmp_map: FRAME_WORDS must be a power of two of at least 16");
    assert ((FRAME_WORDS - OH_WORDS) * NUM_PATHS < (1 << CM_W))
    else $fatal(1, "bl_gmp_map: P does not fit the Cm field");
  end

  // JC handed over must respect Cm <= P
  property p_jc_cm_le_p;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      i_jc_load |-> (32'(i_jc.cm) <= (FRAME_WORDS - OH_WORDS) * 32'(popcount8(
        i_jc.mask & PATH_MASK
    )));
  endproperty
  a_jc_cm_le_p :
  assert property (p_jc_cm_le_p);

  property p_queue_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      i_jc_load |-> (queue_count_r != 2'd2 || queue_pop);
  endproperty
  a_queue_no_overflow :
  assert property (p_queue_no_overflow);

  // Every frame carries exactly Cm data entities: checked when its last
  // row's flags are known, at the next frame's first row
  property p_frame_has_cm;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (advance && s1_valid_r && s1_first_r) |-> (frame_data_count_r == frame_cm_r);
  endproperty
  a_frame_has_cm :
  assert property (p_frame_has_cm);

  property p_stage_bound;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (32'(stage_count_r) + 32'(inflight_r)) <= STAGE_BEATS;
  endproperty
  a_stage_bound :
  assert property (p_stage_bound);

  property p_align_bound;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) 32'(align_count_r) <= ALIGN_SIZE;
  endproperty
  a_align_bound :
  assert property (p_align_bound);

  property p_pair_completes;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (i_cont_valid && beat_held_r) |-> !buf_full;
  endproperty
  a_pair_completes :
  assert property (p_pair_completes);

  property p_row_held;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      (o_row_valid && !i_row_ready) |=> (o_row_valid && $stable(
        o_row_data
    ) && $stable(
        o_row_first
    ));
  endproperty
  a_row_held :
  assert property (p_row_held);
`endif

endmodule
