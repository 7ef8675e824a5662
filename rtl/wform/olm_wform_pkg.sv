package olm_wform_pkg;

  import olm_pkg::*;

  localparam int unsigned STEPS_PER_ROW = NUM_LAYER / 2;
  localparam int unsigned STEP_W = $clog2(STEPS_PER_ROW);
  localparam int unsigned HVEC_W = NUM_ANT * CPLX_W;
  localparam int unsigned WPROD_W = MANT_W + SAMPLE_W + 1;
  localparam int unsigned WEIGHT_W = SAMPLE_W;
  localparam int unsigned TEXP_W = 7;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned NUM_BUF = 2;
  localparam int unsigned QUADS = 4;
  localparam int unsigned PER_QUAD = NUM_ANT / QUADS;
  localparam int unsigned QUAD_W = $clog2(QUADS);
  localparam int unsigned COEF_GROUPS = 4;
  localparam int unsigned GROUP_ANT = NUM_ANT / COEF_GROUPS;
  localparam int unsigned BOUND_W = EXP_W + 1;
  localparam int unsigned BASE_W = EXP_W + 3;
  localparam int unsigned POWER_W = 2 * WEIGHT_W + 4;

  // downlink row shifts are limited to this range, which leaves every weight unchanged
  localparam int signed DL_SHIFT_MIN = -15;
  localparam int signed DL_SHIFT_MAX = 45;

  // what a weight row carries from the multipliers to the sideband pipeline
  typedef struct packed {
    logic                    dir;
    logic                    rbuf;
    logic [LAYER_W-1:0]      row;
    logic                    active;
    ufloat16_t               reg_val;
    logic signed [EXP_W-1:0] bexp;
    logic signed [EXP_W-1:0] rexp;
    logic [MANT_W-1:0]       diag;
  } row_tag_t;

  typedef struct packed {
    row_tag_t row;
    logic     first;
    logic     last;
  } mac_tag_t;

  typedef struct packed {
    logic [JOB_W-1:0] rob;
    wf_op_e           op;
  } retire_t;

  // FORM fields that the A^-1 rows of the group need on arrival
  typedef struct packed {
    logic [LAYERS_W-1:0]     layers;
    ufloat16_t               reg_val;
    logic signed [EXP_W-1:0] bexp;
  } form_param_t;

  // one layer of the sideband row
  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic [SCALE_W-1:0] scale;
    pfloat16_t          gain;
    pfloat16_t          nvar;
  } side_entry_t;

  // the downlink power scale of a group
  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic [SCALE_W-1:0] scale;
  } power_scale_t;

endpackage
