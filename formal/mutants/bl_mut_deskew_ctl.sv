// Count of the no-pair rule as the deskew control reads it, for the M82 miter
module bl_mut_deskew_ctl #(
    parameter int unsigned STARVE_W = 1
) (
    input  logic                i_placed,
    input  logic                i_aligned,
    input  logic [STARVE_W-1:0] i_starve,
    output logic [STARVE_W-1:0] o_starve_seen
);

  // The copies may differ in the cycle after a reset or a realignment, when
  // neither flag is set and the count only feeds a realignment gated by placed_r
  assign o_starve_seen = (i_placed || i_aligned) ? i_starve : '0;

endmodule

bind bl_deskew_ctl bl_mut_deskew_ctl #(
    .STARVE_W(STARVE_W)
) u_starve_view (
    .i_placed     (placed_r),
    .i_aligned    (aligned_r),
    .i_starve     (starve_r),
    .o_starve_seen()
);

bind bl_deskew_ctl_mutant bl_mut_deskew_ctl #(
    .STARVE_W(STARVE_W)
) u_starve_view (
    .i_placed     (placed_r),
    .i_aligned    (aligned_r),
    .i_starve     (starve_r),
    .o_starve_seen()
);
