// Internal state of the rate recovery read by the benches. Verilator 5.052 faults while it
// elaborates a bench below 256-word frames that names the unit's enum states through the
// instance, so they are compared inside the unit by this bind.
module tb_rate_rec_probe #(
    parameter int unsigned RATE_W = 30,
    parameter int unsigned TF_W   = 18
) (
    input logic              i_clamped,
    input logic              i_filling,
    input logic [RATE_W-1:0] i_rate,
    input logic [  TF_W-1:0] i_tf
);
  logic              clamped;
  logic              filling;
  logic [RATE_W-1:0] rate;
  logic [  TF_W-1:0] tf;

  assign clamped = i_clamped;
  assign filling = i_filling;
  assign rate    = i_rate;
  assign tf      = i_tf;
endmodule

bind bl_rate_rec tb_rate_rec_probe #(
    .RATE_W($bits(rate_q8_r)),
    .TF_W  ($bits(tf_r))
) probe (
    .i_clamped(upd_r == UPD_CLAMP),
    .i_filling(state_r == ST_FILL),
    .i_rate   (rate_q8_r),
    .i_tf     (tf_r)
);
