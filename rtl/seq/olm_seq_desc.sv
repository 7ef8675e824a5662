module olm_seq_desc
  import olm_pkg::*;
  import olm_seq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type GRAM_RSP_T = default_gram_rsp_t,
    parameter type INV_RSP_T = default_inv_rsp_t,
    parameter type WF_RSP_T = default_wform_rsp_t,
    localparam int unsigned N = CFG.num_job,
    localparam int unsigned IW = $clog2(N)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // issue
    input logic          alloc,
    input logic [IW-1:0] alloc_idx,

    // write arbiter
    input logic               wr_valid,
    input unit_e              wr_unit,
    input logic      [IW-1:0] wr_idx,
    input GRAM_RSP_T          wr_gram,
    input INV_RSP_T           wr_inv,
    input WF_RSP_T            wr_wf,

    // contents
    output GRAM_RSP_T         gram_res [N],
    output INV_RSP_T          inv_res  [N],
    output logic              timeout  [N],
    output logic      [N-1:0] gram_done,
    output logic      [N-1:0] inv_done,
    output logic      [N-1:0] form_done,
    output logic      [N-1:0] end_done
);

  logic gram_write;
  logic inv_write;
  logic form_write;
  logic end_write;

  assign gram_write = wr_valid && (wr_unit == UNIT_GRAM);
  assign inv_write  = wr_valid && (wr_unit == UNIT_INV);
  assign form_write = wr_valid && (wr_unit == UNIT_WFORM) && (wr_wf.op == WF_FORM);
  assign end_write  = wr_valid && (wr_unit == UNIT_WFORM) && (wr_wf.op != WF_FORM);

  // result flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_done <= '0;
      inv_done  <= '0;
      form_done <= '0;
      end_done  <= '0;
    end else begin
      if (alloc) begin
        gram_done[alloc_idx] <= 1'b0;
        inv_done[alloc_idx]  <= 1'b0;
        form_done[alloc_idx] <= 1'b0;
        end_done[alloc_idx]  <= 1'b0;
      end
      if (gram_write) begin
        gram_done[wr_idx] <= 1'b1;
      end
      if (inv_write) begin
        inv_done[wr_idx] <= 1'b1;
      end
      if (form_write) begin
        form_done[wr_idx] <= 1'b1;
      end
      if (end_write) begin
        end_done[wr_idx] <= 1'b1;
      end
    end
  end

  // operands and results, qualified by the flags
  always_ff @(posedge clk) begin
    if (gram_write) begin
      gram_res[wr_idx] <= wr_gram;
    end
    if (inv_write) begin
      inv_res[wr_idx] <= wr_inv;
    end
    if (end_write) begin
      timeout[wr_idx] <= (wr_wf.status == WF_TIMEOUT);
    end
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  a_write_not_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc && wr_valid |-> (alloc_idx != wr_idx));
  a_gram_once :
  assert property (@(posedge clk) disable iff (!rst_n) gram_write |-> !gram_done[wr_idx]);
  a_inv_once :
  assert property (@(posedge clk) disable iff (!rst_n) inv_write |-> !inv_done[wr_idx]);
  a_form_once :
  assert property (@(posedge clk) disable iff (!rst_n) form_write |-> !form_done[wr_idx]);
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_write |-> !end_done[wr_idx] && form_done[wr_idx] && inv_done[wr_idx] && gram_done[wr_idx]);
  a_write_rob :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> (wr_unit == UNIT_GRAM) ? (wr_gram.rob[IW-1:0] == wr_idx) :
        (wr_unit == UNIT_INV) ? (wr_inv.rob[IW-1:0] == wr_idx) : (wr_wf.rob[IW-1:0] == wr_idx));

  for (genvar i = 0; i < N; i++) begin : g_entry
    a_result_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!gram_done[i] || (32'(gram_res[i].rob) == i)) &&
          (!inv_done[i] || (32'(inv_res[i].rob) == i)));
  end
`endif
`endif

endmodule
