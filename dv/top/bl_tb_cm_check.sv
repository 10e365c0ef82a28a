// Every JC of bl_gmp_ctl against the reference model of the control law
module bl_tb_cm_check
  import bl_pkg::*;
#(
    parameter string       NAME        = "Cm",
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic        [         11:0] i_cm_step_max,
    input logic                        i_frame_start,
    input logic        [    SEQ_W-1:0] i_frame_seq,
    input logic                        i_cont_valid,
    input logic        [    NCO_W-1:0] i_nco_phase,
    input logic        [SLOTS_Q_W-1:0] i_slots_q,
    input logic signed [  SLOTS_Q_W:0] i_slot_step_q,
    input logic        [  SLOTS_W-1:0] i_slots_target,
    input logic        [         15:0] i_gmp_fill,
    input logic        [MAX_PATHS-1:0] i_mask_old,
    input logic        [MAX_PATHS-1:0] i_mask_new,
    input par_t                        i_par_old,
    input par_t                        i_par_new,
    input logic        [    SEQ_W-1:0] i_switch_seq,
    input logic                        i_switch_armed,
    input jc_t                         i_jc_next
);
  import bl_tlm_pkg::gmp_ctl_in_t;
  import bl_tlm_pkg::bl_tlm_gmp_ctl;

  localparam int unsigned PLAN_CYCLES = 7;
  localparam int unsigned REPORTED = 10;

  bl_tlm_gmp_ctl   model = new(NUM_PATHS, FRAME_WORDS);

  int unsigned     errors;
  string           first_error;
  longint unsigned frames_checked;
  longint unsigned frames_wrong;
  longint unsigned cycle;

  // Sequence state: cycles since the frame start and the inputs gathered so far
  bit              seen_reset;
  bit              in_reset;
  bit              planning;
  bit              have_plan;
  bit              plan_wrong;
  int unsigned     since_start;
  longint unsigned since_last;
  gmp_ctl_in_t     inputs;
  gmp_ctl_in_t     planned_from;
  jc_t             expected;

  function automatic void note_error(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= REPORTED) $error("%s: %0d: %s", NAME, cycle, what);
  endfunction

  function automatic string jc_text(jc_t jc);
    return $sformatf("Cm %0d mask %b parity %h", jc.cm, jc.mask, jc.par);
  endfunction

  // The JC carries PIDX only with PV set, and never the reserved bits
  function automatic par_t par_on_wire(par_t par);
    return par.valid ? '{valid: 1'b1, rsv: 4'h0, idx: par.idx} : '0;
  endfunction

  function automatic jc_t reset_jc_of(logic [MAX_PATHS-1:0] mask_old, par_t old_field);
    jc_t jc;
    jc = model.reset_jc(mask_old, old_field);
    jc.par = par_on_wire(jc.par);
    return jc;
  endfunction

  function automatic string inputs_text(gmp_ctl_in_t in);
    return $sformatf({"period %0d fill %0d c %0d phase %0d Q %0d D %0d G %0d armed %0d S %0d old %b new %b ",
                      "parity old %h new %h m %0d"}, in.period, in.fill, in.cont_valid, in.nco_phase, in.slots_q,
                     in.slot_step_q, in.slots_target, in.switch_armed, in.switch_seq, in.mask_old, in.mask_new,
                     in.par_old, in.par_new, in.cm_step_max);
  endfunction

  // End of the run: a checker that saw no plan has checked nothing
  function automatic void close();
    if (frames_checked == 0) note_error("no JC was checked");
    $display("%s: %0d JC checked, %0d wrong; %s", NAME, frames_checked, frames_wrong, model.branches());
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (i_rst_n !== 1'b1) begin
      seen_reset = seen_reset || i_rst_n === 1'b0;
      in_reset = 1'b1;
      planning = 1'b0;
      have_plan = 1'b0;
      model.reset();
    end else if (seen_reset) begin
      // The period counts from the first cycle out of reset
      if (in_reset) since_last = 0;
      in_reset = 1'b0;

      // Sampling cycles of the sequence
      if (i_frame_start === 1'b1) begin
        if (planning)
          note_error($sformatf("frame %0d started %0d cycles after frame %0d, before its plan was out", i_frame_seq,
                               since_start, inputs.seq));
        planning = 1'b1;
        since_start = 0;
        inputs.period = since_last;
        inputs.seq = i_frame_seq;
        inputs.fill = i_gmp_fill;
        inputs.cont_valid = i_cont_valid;
        inputs.nco_phase = i_nco_phase;
        since_last = 0;
      end else begin
        since_start++;
      end
      since_last++;

      if (planning) begin
        case (since_start)
          1: begin
            inputs.slots_q = i_slots_q;
            inputs.slot_step_q = i_slot_step_q;
            inputs.slots_target = i_slots_target;
            inputs.switch_armed = i_switch_armed;
            inputs.switch_seq = i_switch_seq;
          end
          2: begin
            inputs.mask_old = i_mask_old;
            inputs.mask_new = i_mask_new;
            inputs.par_old = i_par_old;
            inputs.par_new = i_par_new;
          end
          4: inputs.cm_step_max = i_cm_step_max;
          PLAN_CYCLES: begin
            expected = model.plan(inputs);
            expected.par = par_on_wire(expected.par);
            planned_from = inputs;
            planning = 1'b0;
            have_plan = 1'b1;
            plan_wrong = 1'b0;
            frames_checked++;
          end
          default: ;
        endcase
      end

      // The output in this cycle
      if (!have_plan) begin
        if (i_jc_next !== reset_jc_of(i_mask_old, i_par_old))
          note_error($sformatf("before the first plan JC is %s, %s expected", jc_text(i_jc_next),
                               jc_text(reset_jc_of(i_mask_old, i_par_old))));
      end else if (i_jc_next !== expected && !plan_wrong) begin
        plan_wrong = 1'b1;
        frames_wrong++;
        note_error($sformatf("JC(%0d) is %s, the model has %s, %0d cycles after the frame start, from %s, %s",
                             16'(planned_from.seq + 2), jc_text(i_jc_next), jc_text(expected), since_start,
                             inputs_text(planned_from), model.terms()));
      end
    end
  end

endmodule

// One checker on the ports of a bl_gmp_ctl instance
`define BL_TB_CM_CHECK(INSTANCE, LABEL, UNIT) \
  bl_tb_cm_check #( \
      .NAME       (LABEL), \
      .NUM_PATHS  (NUM_PATHS), \
      .FRAME_WORDS(FRAME_WORDS) \
  ) INSTANCE ( \
      .i_clk         (UNIT.i_clk), \
      .i_rst_n       (UNIT.i_rst_n), \
      .i_cm_step_max (UNIT.i_cfg.cm_step_max), \
      .i_frame_start (UNIT.i_frame_start), \
      .i_frame_seq   (UNIT.i_frame_seq), \
      .i_cont_valid  (UNIT.i_cont_valid), \
      .i_nco_phase   (UNIT.i_nco_phase), \
      .i_slots_q     (UNIT.i_slots_q), \
      .i_slot_step_q (UNIT.i_slot_step_q), \
      .i_slots_target(UNIT.i_slots_target), \
      .i_gmp_fill    (UNIT.i_gmp_fill), \
      .i_mask_old    (UNIT.i_mask_old), \
      .i_mask_new    (UNIT.i_mask_new), \
      .i_par_old     (UNIT.i_par_old), \
      .i_par_new     (UNIT.i_par_new), \
      .i_switch_seq  (UNIT.i_switch_seq), \
      .i_switch_armed(UNIT.i_switch_armed), \
      .i_jc_next     (UNIT.o_jc_next) \
  );
