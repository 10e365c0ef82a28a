// Types of the member-frame striper
package bl_stripe_pkg;

  // Sending state of one transmit path
  typedef enum logic [2:0] {
    PATH_OFF   = 3'd0,
    PATH_WAIT  = 3'd1,
    PATH_FILL  = 3'd2,
    PATH_RUN   = 3'd3,
    PATH_STOP  = 3'd4,
    PATH_DRAIN = 3'd5,
    PATH_DROP  = 3'd6,
    PATH_PARK  = 3'd7
  } path_state_e;

endpackage
