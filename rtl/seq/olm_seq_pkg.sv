package olm_seq_pkg;

  typedef enum logic [1:0] {
    UNIT_NONE  = 2'd0,
    UNIT_GRAM  = 2'd1,
    UNIT_INV   = 2'd2,
    UNIT_WFORM = 2'd3
  } unit_e;

  localparam int unsigned PC_W = 3;

  // step of each lane in both programs
  localparam logic [PC_W-1:0] PC_GRAM = 3'd0;
  localparam logic [PC_W-1:0] PC_INV = 3'd1;
  localparam logic [PC_W-1:0] PC_FORM = 3'd2;
  localparam logic [PC_W-1:0] PC_BRANCH = 3'd3;

  // operands a step waits for
  typedef struct packed {
    logic gram;
    logic inv;
    logic form;
    logic head;
  } need_t;

  typedef struct packed {
    unit_e           unit;
    olm_pkg::wf_op_e op;
    need_t           need;
    logic            branch;
    logic [PC_W-1:0] target;
    logic            last;
  } uinstr_t;

  typedef enum logic [1:0] {
    END_IDLE   = 2'd0,
    END_BRANCH = 2'd1,
    END_CMD    = 2'd2,
    END_WAIT   = 2'd3
  } end_state_e;

endpackage
