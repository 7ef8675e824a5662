module olm_seq_dispatch
  import olm_pkg::*;
  import olm_seq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type JOB_T = default_job_t,
    parameter type GRAM_CMD_T = default_gram_cmd_t,
    parameter type GRAM_RSP_T = default_gram_rsp_t,
    parameter type INV_CMD_T = default_inv_cmd_t,
    parameter type INV_RSP_T = default_inv_rsp_t,
    parameter type WF_CMD_T = default_wform_cmd_t,
    parameter int unsigned WF_FORM_DEPTH = 4,
    localparam int unsigned N = CFG.num_job,
    localparam int unsigned IW = $clog2(N),
    localparam int unsigned PW = IW + 1,
    localparam int unsigned CW = $clog2(N + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic pivot_skip,

    // reorder table
    input  logic [PW-1:0] head,
    input  logic [PW-1:0] tail,
    input  logic [CW-1:0] rob_count,
    input  logic          rob_empty,
    output logic          gram_idle,
    output logic          retire,

    // jobs by H slot, descriptor by entry
    input JOB_T               slot_job [N],
    input logic      [IW-1:0] d_hslot  [N],
    input GRAM_RSP_T          d_gram   [N],
    input INV_RSP_T           d_inv    [N],
    input logic      [ N-1:0] gram_done,
    input logic      [ N-1:0] inv_done,
    input logic      [ N-1:0] form_done,
    input logic      [ N-1:0] end_done,
    input logic               form_rsp,

    // gram
    output logic      gram_cmd_valid,
    input  logic      gram_cmd_ready,
    output GRAM_CMD_T gram_cmd,

    // inv
    output logic     inv_cmd_valid,
    input  logic     inv_cmd_ready,
    output INV_CMD_T inv_cmd,

    // wform
    output logic    wf_cmd_valid,
    input  logic    wf_cmd_ready,
    output WF_CMD_T wf_cmd
);

  localparam int unsigned BW = $clog2(WF_FORM_DEPTH + 1);
  localparam int unsigned ROM_PORTS = 5;

  logic [IW-1:0] head_idx;

  assign head_idx = head[IW-1:0];

  // jobs seen through their H slots
  logic [IW-1:0] gram_stage_idx;
  logic [IW-1:0] inv_stage_idx;
  logic [IW-1:0] wf_idx;
  JOB_T          wf_job;
  assign wf_job = slot_job[d_hslot[wf_idx]];

  // microcode
  logic               rom_dir [ROM_PORTS];
  logic    [PC_W-1:0] rom_pc  [ROM_PORTS];
  uinstr_t            rom_word[ROM_PORTS];

  olm_seq_ucode #(
      .PORTS(ROM_PORTS)
  ) u_ucode (
      .dir  (rom_dir),
      .pc   (rom_pc),
      .instr(rom_word)
  );

  function automatic logic operands_ready(
      input need_t need, input logic [IW-1:0] idx, input logic [N-1:0] gram_flags,
      input logic [N-1:0] inv_flags, input logic [N-1:0] form_flags, input logic [IW-1:0] head_at);
    return (!need.gram || gram_flags[idx]) && (!need.inv || inv_flags[idx]) &&
        (!need.form || form_flags[idx]) && (!need.head || (idx == head_at));
  endfunction

  // gram lane
  logic   [PW-1:0] gram_fetch_ptr;
  logic   [PW-1:0] gram_sent_ptr;
  logic            gram_stage_valid;
  need_t           gram_stage_need;
  unit_e           gram_stage_unit;
  wf_op_e          gram_stage_op;
  logic            gram_go;
  logic            gram_sent;

  assign rom_dir[0] = slot_job[d_hslot[gram_fetch_ptr[IW-1:0]]].dir;
  assign rom_pc[0]  = PC_GRAM;
  assign gram_sent  = gram_cmd_valid && gram_cmd_ready;
  assign gram_idle  = (gram_sent_ptr == tail);

  olm_seq_lane #(
      .CFG(CFG)
  ) u_gram_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .limit      (tail),
      .fetch_ptr  (gram_fetch_ptr),
      .word       (rom_word[0]),
      .gram_done  (gram_done),
      .inv_done   (inv_done),
      .form_done  (form_done),
      .head_idx   (head_idx),
      .allow      (1'b1),
      .claim      (1'b0),
      .cmd_valid  (gram_cmd_valid),
      .cmd_ready  (gram_cmd_ready),
      .sent       (gram_sent),
      .go         (gram_go),
      .sent_ptr   (gram_sent_ptr),
      .stage_valid(gram_stage_valid),
      .stage_idx  (gram_stage_idx),
      .stage_need (gram_stage_need),
      .stage_unit (gram_stage_unit),
      .stage_op   (gram_stage_op)
  );

  always_ff @(posedge clk) begin
    if (gram_go) begin
      gram_cmd         <= '0;
      gram_cmd.rob     <= gram_stage_idx;
      gram_cmd.hslot   <= slot_job[d_hslot[gram_stage_idx]].hslot;
      gram_cmd.dir     <= slot_job[d_hslot[gram_stage_idx]].dir;
      gram_cmd.layers  <= slot_job[d_hslot[gram_stage_idx]].layers;
      gram_cmd.reg_val <= slot_job[d_hslot[gram_stage_idx]].reg_val;
    end
  end

  // inv lane
  logic   [PW-1:0] inv_fetch_ptr;
  logic   [PW-1:0] inv_sent_ptr;
  logic            inv_stage_valid;
  need_t           inv_stage_need;
  unit_e           inv_stage_unit;
  wf_op_e          inv_stage_op;
  logic            inv_go;
  logic            inv_sent;

  assign rom_dir[1] = slot_job[d_hslot[inv_fetch_ptr[IW-1:0]]].dir;
  assign rom_pc[1]  = PC_INV;
  assign inv_sent   = inv_cmd_valid && inv_cmd_ready;

  olm_seq_lane #(
      .CFG(CFG)
  ) u_inv_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .limit      (gram_sent_ptr),
      .fetch_ptr  (inv_fetch_ptr),
      .word       (rom_word[1]),
      .gram_done  (gram_done),
      .inv_done   (inv_done),
      .form_done  (form_done),
      .head_idx   (head_idx),
      .allow      (1'b1),
      .claim      (1'b0),
      .cmd_valid  (inv_cmd_valid),
      .cmd_ready  (inv_cmd_ready),
      .sent       (inv_sent),
      .go         (inv_go),
      .sent_ptr   (inv_sent_ptr),
      .stage_valid(inv_stage_valid),
      .stage_idx  (inv_stage_idx),
      .stage_need (inv_stage_need),
      .stage_unit (inv_stage_unit),
      .stage_op   (inv_stage_op)
  );

  always_ff @(posedge clk) begin
    if (inv_go) begin
      inv_cmd        <= '0;
      inv_cmd.rob    <= inv_stage_idx;
      inv_cmd.layers <= slot_job[d_hslot[inv_stage_idx]].layers;
    end
  end

  // form lane and the head lane share the wform port
  logic   [PW-1:0] form_fetch_ptr;
  logic   [PW-1:0] form_sent_ptr;
  logic            form_stage_valid;
  logic   [IW-1:0] form_stage_idx;
  need_t           form_stage_need;
  unit_e           form_stage_unit;
  wf_op_e          form_stage_op;
  logic            form_go;
  logic            form_room;
  logic            form_sent;
  logic            wf_sent;
  logic            wf_load;
  logic   [BW-1:0] forms_out;
  logic            end_go;

  assign rom_dir[2] = slot_job[d_hslot[form_fetch_ptr[IW-1:0]]].dir;
  assign rom_pc[2] = PC_FORM;

  // a form is offered only while the form queue of olm_wform has room, so a form held on the
  // port can never block the commit that frees a result buffer
  assign wf_sent = wf_cmd_valid && wf_cmd_ready;
  assign wf_load = !wf_cmd_valid || wf_cmd_ready;
  assign form_sent = wf_sent && (wf_cmd.op == WF_FORM);
  assign form_room = (forms_out < BW'(WF_FORM_DEPTH));

  olm_seq_lane #(
      .CFG(CFG)
  ) u_form_lane (
      .clk        (clk),
      .rst_n      (rst_n),
      .limit      (inv_sent_ptr),
      .fetch_ptr  (form_fetch_ptr),
      .word       (rom_word[2]),
      .gram_done  (gram_done),
      .inv_done   (inv_done),
      .form_done  (form_done),
      .head_idx   (head_idx),
      .allow      (form_room),
      .claim      (end_go),
      .cmd_valid  (wf_cmd_valid),
      .cmd_ready  (wf_cmd_ready),
      .sent       (form_sent),
      .go         (form_go),
      .sent_ptr   (form_sent_ptr),
      .stage_valid(form_stage_valid),
      .stage_idx  (form_stage_idx),
      .stage_need (form_stage_need),
      .stage_unit (form_stage_unit),
      .stage_op   (form_stage_op)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forms_out <= '0;
    end else begin
      forms_out <= forms_out + BW'(form_go) - BW'(form_rsp);
    end
  end

  // head lane: branch on the pivot flag, then commit or discard
  end_state_e end_state;
  uinstr_t    end_instr;
  logic       end_start;
  logic       end_branch;
  logic       taken;

  assign end_start = (end_state == END_IDLE) && !rob_empty && (head != form_sent_ptr);
  assign end_branch = (end_state == END_BRANCH) && operands_ready(
      end_instr.need, head_idx, gram_done, inv_done, form_done, head_idx
  );
  assign end_go = (end_state == END_CMD) && wf_load && operands_ready(
      end_instr.need, head_idx, gram_done, inv_done, form_done, head_idx
  );
  assign taken = end_instr.branch && pivot_skip && d_inv[head_idx].pivot_flag;
  assign retire = (end_state == END_WAIT) && end_done[head_idx];

  assign rom_dir[3] = slot_job[d_hslot[head_idx]].dir;
  assign rom_pc[3] = PC_BRANCH;
  assign rom_dir[4] = slot_job[d_hslot[head_idx]].dir;
  assign rom_pc[4] = taken ? end_instr.target : PC_BRANCH + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_state <= END_IDLE;
    end else begin
      unique case (end_state)
        END_IDLE:   if (end_start) end_state <= END_BRANCH;
        END_BRANCH: if (end_branch) end_state <= END_CMD;
        END_CMD:    if (end_go) end_state <= END_WAIT;
        END_WAIT:   if (retire) end_state <= END_IDLE;
        default:    end_state <= END_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (end_start) begin
      end_instr <= rom_word[3];
    end else if (end_branch) begin
      end_instr <= rom_word[4];
    end
  end

  // wform command, head first
  assign wf_idx = end_go ? head_idx : form_stage_idx;

  always_ff @(posedge clk) begin
    if (end_go || form_go) begin
      wf_cmd            <= '0;
      wf_cmd.rob        <= wf_idx;
      wf_cmd.op         <= end_go ? end_instr.op : form_stage_op;
      wf_cmd.hslot      <= wf_job.hslot;
      wf_cmd.dir        <= wf_job.dir;
      wf_cmd.group      <= wf_job.group;
      wf_cmd.layers     <= wf_job.layers;
      wf_cmd.reg_val    <= wf_job.reg_val;
      wf_cmd.bexp       <= d_gram[wf_idx].bexp;
      wf_cmd.slot       <= wf_job.slot;
      wf_cmd.symbol     <= wf_job.symbol;
      wf_cmd.ver        <= wf_job.ver;
      wf_cmd.prev_ver   <= wf_job.prev_ver;
      wf_cmd.pivot_flag <= d_inv[wf_idx].pivot_flag;
      wf_cmd.pivot_mask <= d_inv[wf_idx].pivot_mask;
      wf_cmd.det        <= wf_job.det;
    end
  end

`ifndef SYNTHESIS
  localparam wf_op_e WF_OP_NONE = wf_op_e'(2'd3);

  // lanes against the reorder table, never passing each other
  logic [IW-1:0] wf_rob;
  logic [PW-1:0] span_gram_sent;
  logic [PW-1:0] span_gram_fetch;
  logic [PW-1:0] span_inv_sent;
  logic [PW-1:0] span_inv_fetch;
  logic [PW-1:0] span_form_sent;
  logic [PW-1:0] span_form_fetch;
  logic          end_cmd_waiting;
  logic          form_cmd_waiting;
  logic          inv_lanes;
  logic          inv_lane_regs;
  logic          inv_end_lane;

  assign wf_rob = wf_cmd.rob[IW-1:0];
  assign span_gram_sent = gram_sent_ptr - head;
  assign span_gram_fetch = gram_fetch_ptr - head;
  assign span_inv_sent = inv_sent_ptr - head;
  assign span_inv_fetch = inv_fetch_ptr - head;
  assign span_form_sent = form_sent_ptr - head;
  assign span_form_fetch = form_fetch_ptr - head;
  assign end_cmd_waiting = wf_cmd_valid && (wf_cmd.op != WF_FORM);
  assign form_cmd_waiting = wf_cmd_valid && (wf_cmd.op == WF_FORM);

  assign inv_lanes = (span_form_sent <= span_form_fetch) &&
      (span_form_fetch <= span_inv_sent) && (span_inv_sent <= span_inv_fetch) &&
      (span_inv_fetch <= span_gram_sent) && (span_gram_sent <= span_gram_fetch) &&
      (span_gram_fetch <= PW'(rob_count)) && (32'(rob_count) <= N);

  assign inv_lane_regs =
      (32'(span_gram_fetch - span_gram_sent) == 32'(gram_stage_valid) + 32'(gram_cmd_valid)) &&
      (!gram_cmd_valid || (32'(gram_cmd.rob) == 32'(gram_sent_ptr[IW-1:0]))) &&
      (!gram_stage_valid || (gram_stage_idx == IW'(gram_sent_ptr + PW'(gram_cmd_valid)))) &&
      (32'(span_inv_fetch - span_inv_sent) == 32'(inv_stage_valid) + 32'(inv_cmd_valid)) &&
      (!inv_cmd_valid || (32'(inv_cmd.rob) == 32'(inv_sent_ptr[IW-1:0]))) &&
      (!inv_stage_valid || (inv_stage_idx == IW'(inv_sent_ptr + PW'(inv_cmd_valid)))) &&
      (32'(span_form_fetch - span_form_sent) ==
          32'(form_stage_valid) + 32'(form_cmd_waiting)) &&
      (!form_cmd_waiting || ((32'(wf_cmd.rob) == 32'(form_sent_ptr[IW-1:0])) &&
          gram_done[wf_rob] && inv_done[wf_rob])) &&
      (!end_cmd_waiting || form_done[head_idx]) &&
      (!form_stage_valid || ((form_stage_idx == IW'(form_sent_ptr + PW'(form_cmd_waiting))) &&
          (form_stage_op == WF_FORM)));

  // the fetch registers hold the words the ROM gives for their jobs
  logic               check_dir [ROM_PORTS];
  logic    [PC_W-1:0] check_pc  [ROM_PORTS];
  uinstr_t            check_word[ROM_PORTS];
  logic               inv_words;

  olm_seq_ucode #(
      .PORTS(ROM_PORTS)
  ) u_ucode_check (
      .dir  (check_dir),
      .pc   (check_pc),
      .instr(check_word)
  );

  assign check_dir[0] = slot_job[d_hslot[gram_stage_idx]].dir;
  assign check_pc[0] = PC_GRAM;
  assign check_dir[1] = slot_job[d_hslot[inv_stage_idx]].dir;
  assign check_pc[1] = PC_INV;
  assign check_dir[2] = slot_job[d_hslot[form_stage_idx]].dir;
  assign check_pc[2] = PC_FORM;
  assign check_dir[3] = slot_job[d_hslot[head_idx]].dir;
  assign check_pc[3] = PC_BRANCH;
  assign check_dir[4] = slot_job[d_hslot[head_idx]].dir;
  assign check_pc[4]  = (check_word[3].branch && pivot_skip && d_inv[head_idx].pivot_flag) ?
      check_word[3].target : PC_BRANCH + 1'b1;

  assign inv_words =
      (!gram_stage_valid || ((gram_stage_need == check_word[0].need) &&
          (gram_stage_unit == check_word[0].unit) && (gram_stage_op == check_word[0].op))) &&
      (!inv_stage_valid || ((inv_stage_need == check_word[1].need) &&
          (inv_stage_unit == check_word[1].unit) && (inv_stage_op == check_word[1].op))) &&
      (!form_stage_valid || ((form_stage_need == check_word[2].need) &&
          (form_stage_unit == check_word[2].unit) && (form_stage_op == check_word[2].op))) &&
      ((end_state != END_BRANCH) || (end_instr == check_word[3])) &&
      (!((end_state == END_CMD) || (end_state == END_WAIT)) ||
          ((end_instr == check_word[4]) && inv_done[head_idx]));

  assign inv_end_lane =
      ((end_state == END_IDLE) || ((rob_count != '0) && (span_form_sent != '0))) &&
      (!end_cmd_waiting || ((end_state == END_WAIT) && (32'(wf_cmd.rob) == 32'(head_idx)) &&
          (wf_cmd.op != WF_OP_NONE))) &&
      ((end_state != END_CMD) || ((end_instr.op != WF_FORM) && (end_instr.op != WF_OP_NONE)));

`ifndef FORMAL
  // handshakes
  a_gram_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gram_cmd_valid && !gram_cmd_ready |=> gram_cmd_valid && $stable(
      gram_cmd
  ));
  a_inv_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_cmd_valid && !inv_cmd_ready |=> inv_cmd_valid && $stable(
      inv_cmd
  ));
  a_wf_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wf_cmd_valid && !wf_cmd_ready |=> wf_cmd_valid && $stable(
      wf_cmd
  ));

  a_lane_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!gram_go || (gram_stage_unit == UNIT_GRAM)) && (!inv_go || (inv_stage_unit == UNIT_INV)) &&
        (!form_go || (form_stage_unit == UNIT_WFORM)) &&
        (!end_go || ((end_instr.unit == UNIT_WFORM) && end_instr.last)));
  a_wf_credit :
  assert property (@(posedge clk) disable iff (!rst_n) forms_out <= BW'(WF_FORM_DEPTH));

  // structural invariants
  a_inv_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) inv_lanes);
  a_inv_lane_regs :
  assert property (@(posedge clk) disable iff (!rst_n) inv_lane_regs);
  a_inv_end_lane :
  assert property (@(posedge clk) disable iff (!rst_n) inv_end_lane);
  a_inv_words :
  assert property (@(posedge clk) disable iff (!rst_n) inv_words);

  // commit at the head
  a_commit_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    wf_cmd_valid && (wf_cmd.op != WF_FORM) |-> !rob_empty && (wf_rob == head_idx));
`else
  // one-expression forms for the proof
  f_inv_lanes :
  assert property (@(posedge clk) !rst_n || inv_lanes);
  f_inv_lane_regs :
  assert property (@(posedge clk) !rst_n || inv_lane_regs);
  f_inv_end_lane :
  assert property (@(posedge clk) !rst_n || inv_end_lane);
  f_inv_words :
  assert property (@(posedge clk) !rst_n || inv_words);
  f_commit_head :
  assert property (@(posedge clk)
    !rst_n || !wf_cmd_valid || (wf_cmd.op == WF_FORM) || (!rob_empty && (wf_rob == head_idx)));
`endif
`endif

endmodule
