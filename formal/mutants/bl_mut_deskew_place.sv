// Watch set of the placement as the snapshot check reads it, for the M88 miter
module bl_mut_deskew_place #(
    parameter int unsigned NUM_PATHS = 1
) (
    input  logic                 i_waiting,
    input  logic [NUM_PATHS-1:0] i_watched,
    output logic [NUM_PATHS-1:0] o_watched_seen
);

  // The copies may differ in the cycle after a reset, when the placement
  // waits and the check is gated off
  assign o_watched_seen = i_waiting ? '0 : i_watched;

endmodule

bind bl_deskew_place bl_mut_deskew_place #(
    .NUM_PATHS(NUM_PATHS)
) u_watch_view (
    .i_waiting     (place_r == PL_WAIT),
    .i_watched     (watched_r),
    .o_watched_seen()
);

bind bl_deskew_place_mutant bl_mut_deskew_place #(
    .NUM_PATHS(NUM_PATHS)
) u_watch_view (
    .i_waiting     (place_r == PL_WAIT),
    .i_watched     (watched_r),
    .o_watched_seen()
);
