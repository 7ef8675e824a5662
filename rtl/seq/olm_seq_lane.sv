module olm_seq_lane
  import olm_pkg::*;
  import olm_seq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned N = CFG.num_job,
    localparam int unsigned IW = $clog2(N),
    localparam int unsigned PW = IW + 1
) (
    input logic clk,
    input logic rst_n,

    // fetch, the lane stops at limit
    input  logic    [PW-1:0] limit,
    output logic    [PW-1:0] fetch_ptr,
    input  logic    [IW-1:0] fetch_idx,
    input  uinstr_t          word,

    // operands
    input logic [ N-1:0] gram_done,
    input logic [ N-1:0] inv_done,
    input logic [ N-1:0] form_done,
    input logic [IW-1:0] head_idx,

    // command port
    input  logic allow,
    input  logic claim,
    input  logic other_go,
    output logic cmd_valid,
    input  logic cmd_ready,
    input  logic sent,

    // dispatch
    output logic            go,
    output logic   [PW-1:0] sent_ptr,
    output logic            stage_valid,
    output logic   [IW-1:0] stage_idx,
    output need_t           stage_need,
    output unit_e           stage_unit,
    output wf_op_e          stage_op
);

  logic fetch;
  logic operands;
  logic unused_word;

  // the lanes carry no branch, it is taken by the head lane
  assign unused_word = ^{word.branch, word.target, word.last};

  assign operands = (!stage_need.gram || gram_done[stage_idx]) &&
      (!stage_need.inv || inv_done[stage_idx]) && (!stage_need.form || form_done[stage_idx]) &&
      (!stage_need.head || (stage_idx == head_idx));

  // a claim by another lane in this cycle goes first, and a lane sharing the port loads it when
  // it goes after this one
  assign go = stage_valid && (!cmd_valid || cmd_ready) && !claim && allow && operands;
  assign fetch = (fetch_ptr != limit) && (!stage_valid || go);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr   <= '0;
      sent_ptr    <= '0;
      stage_valid <= 1'b0;
      cmd_valid   <= 1'b0;
    end else begin
      if (fetch) begin
        fetch_ptr <= fetch_ptr + 1'b1;
      end
      if (sent) begin
        sent_ptr <= sent_ptr + 1'b1;
      end
      if (fetch) begin
        stage_valid <= 1'b1;
      end else if (go) begin
        stage_valid <= 1'b0;
      end
      if (go || claim || other_go) begin
        cmd_valid <= 1'b1;
      end else if (cmd_ready) begin
        cmd_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      stage_idx  <= fetch_idx;
      stage_need <= word.need;
      stage_unit <= word.unit;
      stage_op   <= word.op;
    end
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  a_fetch_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(PW'(limit - fetch_ptr)) <= N);
  a_sent_counted :
  assert property (@(posedge clk) disable iff (!rst_n) sent |-> cmd_valid && cmd_ready);
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim || other_go |-> !cmd_valid || cmd_ready);
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(go && other_go));
`endif
`endif

endmodule
