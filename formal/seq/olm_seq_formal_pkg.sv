package olm_seq_formal_pkg;

  import olm_pkg::wf_op_e;
  import olm_pkg::wf_status_e;

  // the data fields are cut to one bit, so the proof carries only what steers the sequencer
  virtual class olm_seq_formal_types #(
      parameter int unsigned IW = 2
  );
    typedef struct packed {
      logic [IW-1:0] hslot;
      logic          dir;
      logic          group;
      logic          slot;
      logic          symbol;
      logic          ver;
      logic          prev_ver;
      logic          layers;
      logic          reg_val;
      logic          det;
    } job_t;

    typedef struct packed {
      logic [IW-1:0] rob;
      logic [IW-1:0] hslot;
      logic          dir;
      logic          layers;
      logic          reg_val;
    } gram_cmd_t;

    typedef struct packed {
      logic [IW-1:0] rob;
      logic          bexp;
    } gram_rsp_t;

    typedef struct packed {
      logic [IW-1:0] rob;
      logic          layers;
    } inv_cmd_t;

    typedef struct packed {
      logic [IW-1:0] rob;
      logic          pivot_flag;
      logic          pivot_mask;
    } inv_rsp_t;

    typedef struct packed {
      logic [IW-1:0] rob;
      wf_op_e        op;
      logic [IW-1:0] hslot;
      logic          dir;
      logic          group;
      logic          layers;
      logic          reg_val;
      logic          bexp;
      logic          slot;
      logic          symbol;
      logic          ver;
      logic          prev_ver;
      logic          pivot_flag;
      logic          pivot_mask;
      logic          det;
    } wform_cmd_t;

    typedef struct packed {
      logic [IW-1:0] rob;
      wf_op_e        op;
      wf_status_e    status;
    } wform_rsp_t;
  endclass

  typedef struct packed {
    logic retire;
    logic dir;
    logic group;
    logic latency;
    logic pivot;
    logic timeout;
  } seq_evt_t;

endpackage
