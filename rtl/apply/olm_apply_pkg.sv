package olm_apply_pkg;

  // outcome of a group occurrence, chosen at its first beat
  typedef enum logic [1:0] {
    MODE_USE     = 2'd0,
    MODE_MISSING = 2'd1,
    MODE_ZERO    = 2'd2
  } mode_e;

endpackage
