// Gate-level stand-in for bl_imux_top: the synthesized pnr build behind the RTL
// ports, so that the top-level testbench runs on the netlist unchanged. It stops
// at once if the testbench asks for another size than the netlist was built at,
// and checks that every control output is known from the first edge after reset.
module bl_imux_top
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS    = 2,
    parameter int unsigned MAX_SLOTS    = 80,
    parameter int unsigned FRAME_WORDS  = 512,
    parameter int unsigned DESKEW_WORDS = 512
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_ing_tvalid,
    output logic                               o_ing_tready,
    input  logic [   BEAT_W-1:0]               i_ing_tdata,
    input  logic [   KEEP_W-1:0]               i_ing_tkeep,
    input  logic                               i_ing_tlast,
    output logic                               o_egr_tvalid,
    output logic [   BEAT_W-1:0]               o_egr_tdata,
    output logic [   KEEP_W-1:0]               o_egr_tkeep,
    output logic                               o_egr_tlast,
    output logic                               o_egr_tuser,
    output logic [NUM_PATHS-1:0]               o_tx_valid,
    input  logic [NUM_PATHS-1:0]               i_tx_ready,
    output logic [NUM_PATHS-1:0][ENTITY_W-1:0] o_tx_data,
    input  logic [NUM_PATHS-1:0]               i_rx_valid,
    input  logic [NUM_PATHS-1:0][ENTITY_W-1:0] i_rx_data,
    input  logic                               i_psel,
    input  logic                               i_penable,
    input  logic                               i_pwrite,
    input  logic [         11:0]               i_paddr,
    input  logic [         31:0]               i_pwdata,
    input  logic [          3:0]               i_pstrb,
    input  logic [          2:0]               i_pprot,
    output logic [         31:0]               o_prdata,
    output logic                               o_pready,
    output logic                               o_pslverr,
    output logic                               o_irq,
    // time of day
    input  logic [        TOD_W-1:0]           i_tod,
    input  logic                               i_tod_step,
    output logic                               o_tod_valid,
    output logic [ TOD_OFFSET_W-1:0]           o_tod_offset,
    output logic [  TOD_DELAY_W-1:0]           o_tod_delay,
    output logic [        TOD_W-1:0]           o_tod_time,
    output logic [   PATH_IDX_W-1:0]           o_tod_path,
    output logic [                1:0]         o_tod_flags
);

  // Deskew row probes of the latency tests. The netlist keeps no such names, so
  // they stay undriven here and the latency tests cannot run on gates.
  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);

  logic              aligned_valid;
  logic [ SEQ_W-1:0] aligned_seq;
  logic [WORD_W-1:0] aligned_word;

  // Probes of the Cm checker and the rate traces. The flat netlist keeps no
  // unit ports, so these stay undriven as well, and the testbench leaves the
  // Cm checker out when BL_GATE_LEVEL is defined.
  if (1) begin : u_gmp_ctl
    logic                        i_clk;
    logic                        i_rst_n;
    cfg_t                        i_cfg;
    logic                        i_frame_start;
    logic        [    SEQ_W-1:0] i_frame_seq;
    logic                        i_cont_valid;
    logic        [    NCO_W-1:0] i_nco_phase;
    logic        [SLOTS_Q_W-1:0] i_slots_q;
    logic signed [  SLOTS_Q_W:0] i_slot_step_q;
    logic        [  SLOTS_W-1:0] i_slots_target;
    logic        [         15:0] i_gmp_fill;
    logic        [MAX_PATHS-1:0] i_mask_old;
    logic        [MAX_PATHS-1:0] i_mask_new;
    logic        [    SEQ_W-1:0] i_switch_seq;
    logic                        i_switch_armed;
    jc_t                         o_jc_next;
  end

  if (1) begin : u_rate_rec
    logic            i_rst_n;
    logic            i_frame;
    logic [CM_W-1:0] i_frame_cm;
    logic            i_frame_lost;
    logic [    15:0] i_fill;
    logic            o_rd_en;
    if (1) begin : probe
      logic        clamped;
      logic [63:0] rate;
      logic [31:0] tf;
    end
  end

  // Size of the netlist
  localparam int unsigned BUILT_PATHS = 2;
  localparam int unsigned BUILT_SLOTS = 80;
  localparam int unsigned BUILT_FRAME_WORDS = 512;
  localparam int unsigned BUILT_DESKEW_WORDS = 512;

  initial begin
    if (NUM_PATHS != BUILT_PATHS || MAX_SLOTS != BUILT_SLOTS ||
        FRAME_WORDS != BUILT_FRAME_WORDS || DESKEW_WORDS != BUILT_DESKEW_WORDS)
      $fatal(
          1,
          "bl_imux_top netlist is built for %0d paths, %0d slots, %0d and %0d words",
          BUILT_PATHS,
          BUILT_SLOTS,
          BUILT_FRAME_WORDS,
          BUILT_DESKEW_WORDS
      );
  end

  bl_imux_top_gates u_gates (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ing_tvalid(i_ing_tvalid),
      .o_ing_tready(o_ing_tready),
      .i_ing_tdata (i_ing_tdata),
      .i_ing_tkeep (i_ing_tkeep),
      .i_ing_tlast (i_ing_tlast),
      .o_egr_tvalid(o_egr_tvalid),
      .o_egr_tdata (o_egr_tdata),
      .o_egr_tkeep (o_egr_tkeep),
      .o_egr_tlast (o_egr_tlast),
      .o_egr_tuser (o_egr_tuser),
      .o_tx_valid  (o_tx_valid),
      .i_tx_ready  (i_tx_ready),
      .o_tx_data   (o_tx_data),
      .i_rx_valid  (i_rx_valid),
      .i_rx_data   (i_rx_data),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_prdata    (o_prdata),
      .o_pready    (o_pready),
      .o_pslverr   (o_pslverr),
      .o_irq       (o_irq),
      .i_tod       (i_tod),
      .i_tod_step  (i_tod_step),
      .o_tod_valid (o_tod_valid),
      .o_tod_offset(o_tod_offset),
      .o_tod_delay (o_tod_delay),
      .o_tod_time  (o_tod_time),
      .o_tod_path  (o_tod_path),
      .o_tod_flags (o_tod_flags)
  );

  // Assertions
  logic out_of_reset_r;

  always_ff @(posedge i_clk) begin
    out_of_reset_r <= (i_rst_n === 1'b1);
  end

  a_control_known :
  assert property (@(posedge i_clk) out_of_reset_r |-> !$isunknown(
      {o_ing_tready, o_egr_tvalid, o_tx_valid, o_pready, o_pslverr, o_irq, o_tod_valid}
  ));

endmodule
