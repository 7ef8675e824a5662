module olm_seq_ucode
  import olm_pkg::*;
  import olm_seq_pkg::*;
#(
    parameter int unsigned PORTS = 1
) (
    input  logic               dir  [PORTS],
    input  logic    [PC_W-1:0] pc   [PORTS],
    output uinstr_t            instr[PORTS]
);

  localparam logic [PC_W-1:0] PC_COMMIT = 3'd4;
  localparam logic [PC_W-1:0] PC_DISCARD = 3'd5;

  localparam logic [PC_W:0] UL_GRAM = {DIR_UL, PC_GRAM};
  localparam logic [PC_W:0] UL_INV = {DIR_UL, PC_INV};
  localparam logic [PC_W:0] UL_FORM = {DIR_UL, PC_FORM};
  localparam logic [PC_W:0] UL_BRANCH = {DIR_UL, PC_BRANCH};
  localparam logic [PC_W:0] UL_COMMIT = {DIR_UL, PC_COMMIT};
  localparam logic [PC_W:0] UL_DISCARD = {DIR_UL, PC_DISCARD};
  localparam logic [PC_W:0] DL_GRAM = {DIR_DL, PC_GRAM};
  localparam logic [PC_W:0] DL_INV = {DIR_DL, PC_INV};
  localparam logic [PC_W:0] DL_FORM = {DIR_DL, PC_FORM};
  localparam logic [PC_W:0] DL_BRANCH = {DIR_DL, PC_BRANCH};
  localparam logic [PC_W:0] DL_COMMIT = {DIR_DL, PC_COMMIT};
  localparam logic [PC_W:0] DL_DISCARD = {DIR_DL, PC_DISCARD};

  function automatic uinstr_t word(input logic [PC_W:0] addr);
    uinstr_t w;
    w = '0;
    unique case (addr)

      // uplink mmse
      UL_GRAM: w.unit = UNIT_GRAM;
      UL_INV:  w.unit = UNIT_INV;
      UL_FORM: begin
        w.unit      = UNIT_WFORM;
        w.op        = WF_FORM;
        w.need.gram = 1'b1;
        w.need.inv  = 1'b1;
      end
      UL_BRANCH: begin
        w.need.inv = 1'b1;
        w.branch   = 1'b1;
        w.target   = PC_DISCARD;
      end
      UL_COMMIT: begin
        w.unit      = UNIT_WFORM;
        w.op        = WF_COMMIT;
        w.need.form = 1'b1;
        w.need.head = 1'b1;
        w.last      = 1'b1;
      end
      UL_DISCARD: begin
        w.unit      = UNIT_WFORM;
        w.op        = WF_DISCARD;
        w.need.form = 1'b1;
        w.need.head = 1'b1;
        w.last      = 1'b1;
      end

      // downlink rzf
      DL_GRAM: w.unit = UNIT_GRAM;
      DL_INV:  w.unit = UNIT_INV;
      DL_FORM: begin
        w.unit      = UNIT_WFORM;
        w.op        = WF_FORM;
        w.need.gram = 1'b1;
        w.need.inv  = 1'b1;
      end
      DL_BRANCH: begin
        w.need.inv = 1'b1;
        w.branch   = 1'b1;
        w.target   = PC_DISCARD;
      end
      DL_COMMIT: begin
        w.unit      = UNIT_WFORM;
        w.op        = WF_COMMIT;
        w.need.form = 1'b1;
        w.need.head = 1'b1;
        w.last      = 1'b1;
      end
      DL_DISCARD: begin
        w.unit      = UNIT_WFORM;
        w.op        = WF_DISCARD;
        w.need.form = 1'b1;
        w.need.head = 1'b1;
        w.last      = 1'b1;
      end

      default: w = '0;
    endcase
    return w;
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign instr[p] = word({dir[p], pc[p]});
  end

endmodule
