module olm_inv
  import olm_pkg::*;
  import olm_inv_pkg::*;
  import olm_inv_prog_pkg::*;
#(
    parameter  cfg_t       CFG = CFG_DEFAULT,
    localparam inv_sizes_t Z   = olm_inv_sizes(CFG)
) (
    input logic        clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic        rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [23:0] pivot_thr,

    input  logic                    cmd_valid,
    output logic                    cmd_ready,
    input  olm_cfg#(CFG)::inv_cmd_t cmd,

    output logic                    rsp_valid,
    input  logic                    rsp_ready,
    output olm_cfg#(CFG)::inv_rsp_t rsp,

    input  logic                 a_valid,
    output logic                 a_ready,
    input  olm_cfg#(CFG)::arow_t a,

    output logic                     ainv_valid,
    input  logic                     ainv_ready,
    output olm_cfg#(CFG)::ainv_row_t ainv,
    output olm_cfg#(CFG)::ldl_t      ainv_ldl
);

  localparam sizes_t SZ = olm_sizes(CFG);
  localparam int unsigned ROWS = Z.rows;
  localparam int unsigned ROW_W = Z.row_w;
  localparam int unsigned PAIR_W = Z.pair_w;
  localparam int unsigned PROG_LEN = prog_len(ROWS);
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned RSP_DEPTH = 4;

  typedef olm_cfg#(CFG)::inv_cmd_t cmd_t;
  typedef olm_cfg#(CFG)::inv_rsp_t rsp_t;
  typedef olm_cfg#(CFG)::ldl_t ldl_t;
  typedef olm_inv_cfg#(CFG)::cf_row_t cf_row_t;
  typedef olm_inv_cfg#(CFG)::prog_op_t prog_op_t;

  if (PROG_LEN == 0 || PROG_LEN > 2 ** PC_W) begin : g_layer_check
    $error("olm_inv: num_layer must be 2, 4, 8 or 16, the layer counts of its program table");
  end

  if (SZ.mant_w != M_W) begin : g_mant_check
    $error("olm_inv: mant_w must be 24, the mantissa width of the inversion");
  end

  // the program entry of a slot, cut to the index widths of this layer count
  function automatic prog_op_t prog_entry(input logic [PC_W-1:0] slot);
    prog_word_t word;
    word = prog_word(ROWS, slot);
    return '{kind: word.kind, idx: ROW_W'(word.idx), pair: PAIR_W'(word.pair)};
  endfunction

  // no transfer is accepted in reset or in its first cycle
  logic alive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // command and response queues
  logic    cmd_head_valid;
  logic    cmd_room;
  logic    cmd_pop;
  cmd_t    cmd_head;
  logic    rsp_push;
  logic [$clog2(CMD_DEPTH+1)-1:0] unused_cmd_count;
  logic [$clog2(RSP_DEPTH+1)-1:0] unused_rsp_count;
  logic    rsp_room;
  rsp_t    rsp_word;

  olm_fifo #(
      .T    (cmd_t),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid && alive),
      .in_ready (cmd_room),
      .in_data  (cmd),
      .out_valid(cmd_head_valid),
      .out_ready(cmd_pop),
      .out_data (cmd_head),
      .count    (unused_cmd_count)
  );

  olm_fifo #(
      .T    (rsp_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_push),
      .in_ready (rsp_room),
      .in_data  (rsp_word),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp),
      .count    (unused_rsp_count)
  );

  // contexts
  logic [     CTX-1:0] busy;
  logic [    PC_W-1:0] pc         [CTX];
  logic [    ROWS-1:0] present    [CTX];
  logic [     CTX-1:0] r0_ready;
  logic [SZ.job_w-1:0] row_rob    [CTX];
  logic [SZ.job_w-1:0] out_rob    [CTX];
  logic [   CTX_W-1:0] alloc_ptr;
  logic [   CTX_W-1:0] gate_ptr;
  logic [   CTX_W-1:0] phase;
  logic [   CTX_W-1:0] phase_next;

  // input rows
  logic                in_active;
  logic [   CTX_W-1:0] in_ctx;
  logic [   ROW_W-1:0] in_row;
  logic                a_take;
  logic                start;
  logic [   CTX_W-1:0] row_ctx;

  assign cmd_ready = cmd_room && alive;
  assign a_ready = alive && (in_active || !busy[alloc_ptr]);
  assign a_take = a_valid && a_ready;
  assign start = a_take && !in_active;
  assign row_ctx = in_active ? in_ctx : alloc_ptr;

  // finished rows from the datapath
  logic                  out_valid;
  logic     [ CTX_W-1:0] out_ctx;
  logic     [PAIR_W-1:0] out_pair;
  cf_row_t               out_rows    [  2];

  // issue
  prog_op_t              op;
  logic     [ ROW_W-1:0] row_even;
  logic                  rows_ok;
  logic                  need_rows;
  logic                  need_r0;
  logic                  is_gate;
  logic                  gate_ok;
  logic                  running;
  logic                  op_ready;
  logic                  advance;
  logic                  issue_valid;
  logic     [  ROWS-1:0] flags       [CTX];
  logic     [  ROWS-1:0] layer_mask;
  logic     [   CTX-1:0] drained;

  assign row_even = ROW_W'({op.pair, 1'b0});
  assign running = busy[phase];
  assign need_rows = op.kind == OP_ELIM && op.idx == '0;
  assign need_r0 = (op.kind == OP_ELIM || op.kind == OP_ACC) && op.idx == '0;
  assign rows_ok   = present[phase][0] && present[phase][row_even+1'b1] &&
                     (row_even == '0 || present[phase][row_even]);
  assign is_gate = op.kind == OP_ACC && op.idx == ROW_W'(ROWS - 1) && op.pair == '0;
  // a context starts its output pairs once the rows of its previous group have all been read
  assign gate_ok = phase == gate_ptr && cmd_head_valid && rsp_room && drained[phase];
  assign op_ready  = (!need_rows || rows_ok) && (!need_r0 || r0_ready[phase]) &&
                     (!is_gate || gate_ok);
  assign advance = running && (op.kind == OP_NOP || op_ready);
  assign issue_valid = running && op.kind != OP_NOP && op_ready;
  assign cmd_pop = issue_valid && is_gate;
  assign rsp_push = cmd_pop;

  assign layer_mask = (cmd_head.layers >= LAYERS_W'(ROWS)) ? '1 :
                      ROWS'((ROWS + 1)'(1) << cmd_head.layers) - 1'b1;

  always_comb begin
    rsp_word            = '0;
    rsp_word.rob        = cmd_head.rob;
    rsp_word.pivot_mask = flags[phase] & layer_mask;
    rsp_word.pivot_flag = (flags[phase] & layer_mask) != '0;
  end

  // The program is read one cycle ahead for the context that issues next, to keep the table
  // out of the issue path. A start in that cycle resets its program counter, so slot 0 is read.
  assign phase_next = phase + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op <= '{kind: OP_NOP, idx: '0, pair: '0};
    end else if (start && alloc_ptr == phase_next) begin
      op <= prog_entry('0);
    end else begin
      op <= prog_entry(pc[phase_next]);
    end
  end

  // input and pivot 0 progress
  logic             in_written;
  logic [CTX_W-1:0] in_written_ctx;
  logic [ROW_W-1:0] in_written_row;
  logic             r0_written;
  logic [CTX_W-1:0] r0_written_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= '0;
      r0_ready  <= '0;
      alloc_ptr <= '0;
      gate_ptr  <= '0;
      phase     <= '0;
      in_active <= 1'b0;
      in_ctx    <= '0;
      in_row    <= '0;
      for (int c = 0; c < CTX; c++) begin
        pc[c]      <= '0;
        present[c] <= '0;
      end
    end else begin
      phase <= phase + 1'b1;

      if (a_take) begin
        in_ctx    <= row_ctx;
        in_row    <= in_row + 1'b1;
        in_active <= in_row != ROW_W'(ROWS - 1);
      end
      if (start) begin
        busy[alloc_ptr]     <= 1'b1;
        pc[alloc_ptr]       <= '0;
        present[alloc_ptr]  <= '0;
        r0_ready[alloc_ptr] <= 1'b0;
        alloc_ptr           <= alloc_ptr + 1'b1;
      end
      if (in_written) begin
        present[in_written_ctx][in_written_row] <= 1'b1;
      end
      if (r0_written) begin
        r0_ready[r0_written_ctx] <= 1'b1;
      end

      if (advance) begin
        pc[phase] <= pc[phase] + 1'b1;
        if (pc[phase] == PC_W'(PROG_LEN - 1)) begin
          busy[phase] <= 1'b0;
        end
      end
      if (cmd_pop) begin
        gate_ptr <= gate_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      row_rob[alloc_ptr] <= a.rob;
    end
    if (cmd_pop) begin
      out_rob[phase] <= cmd_head.rob;
    end
  end

  // Factors of the group on ainv. A group's factors are queued when its output starts and leave
  // with its last row. At most one group per context is between the two, so the queue never fills.
  ldl_t                     factors          [CTX];
  logic                     ldl_room;
  logic                     ldl_valid;
  logic [$clog2(CTX+1)-1:0] unused_ldl_count;

  // datapath
  olm_inv_dp #(
      .CFG(CFG)
  ) u_dp (
      .clk            (clk),
      .rst_n          (rst_n),
      .pivot_thr      (pivot_thr),
      .in_valid       (a_take),
      .in_ctx         (row_ctx),
      .in_row         (in_row),
      .in_data        (a.data),
      .in_written     (in_written),
      .in_written_ctx (in_written_ctx),
      .in_written_row (in_written_row),
      .r0_written     (r0_written),
      .r0_written_ctx (r0_written_ctx),
      .start_valid    (start),
      .start_ctx      (alloc_ptr),
      .flags          (flags),
      .issue_valid    (issue_valid),
      .issue_ctx      (phase),
      .issue_ctx_next (phase_next),
      .issue_op       (op),
      .out_valid      (out_valid),
      .out_ctx        (out_ctx),
      .out_pair       (out_pair),
      .out_rows       (out_rows),
      .factors        (factors),
      .factor_read    (cmd_pop),
      .factor_read_ctx(phase)
  );

  olm_fifo #(
      .T    (ldl_t),
      .DEPTH(CTX)
  ) u_ldl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_pop),
      .in_ready (ldl_room),
      .in_data  (factors[phase]),
      .out_valid(ldl_valid),
      .out_ready(ainv_valid && ainv_ready && ainv.last),
      .out_data (ainv_ldl),
      .count    (unused_ldl_count)
  );

  olm_inv_out #(
      .CFG(CFG)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (out_valid),
      .in_ctx    (out_ctx),
      .in_rob    (out_rob[out_ctx]),
      .in_pair   (out_pair),
      .in_rows   (out_rows),
      .ainv_valid(ainv_valid),
      .ainv_ready(ainv_ready),
      .ainv      (ainv),
      .drained   (drained)
  );

`ifdef FORMAL
  // cycles since each context's group started, saturating
  localparam int unsigned AGE_W = 4;
  localparam logic [AGE_W-1:0] R0_AGE = 4'd12;

  logic [AGE_W-1:0] f_age[CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        f_age[c] <= '1;
      end
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (start && alloc_ptr == CTX_W'(c)) begin
          f_age[c] <= '0;
        end else if (f_age[c] != '1) begin
          f_age[c] <= f_age[c] + 1'b1;
        end
      end
    end
  end

  f_r0_wait :
  assert property (@(posedge clk) !rst_n || !(running && need_r0) || r0_ready[phase]);
  f_in_row :
  assert property (@(posedge clk) !rst_n || in_active || in_row == '0);
  for (genvar c = 0; c < CTX; c++) begin : g_f_age
    f_r0_age :
    assert property (@(posedge clk) !rst_n || !busy[c] || f_age[c] < R0_AGE || r0_ready[c]);
  end
  c_r0_issue :
  cover property (@(posedge clk) rst_n && issue_valid && need_r0 && op.kind == OP_ELIM);
`endif

`ifndef SYNTHESIS
  a_r0_wait :
  assert property (@(posedge clk) disable iff (!rst_n) running && need_r0 |-> r0_ready[phase]);
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) a_take |-> a.row == LAYER_W'(in_row));
  a_row_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_take |-> a.last == (in_row == ROW_W'(ROWS - 1)));
  a_rob_pairing :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |-> cmd_head.rob == row_rob[phase]);
  a_gate_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && is_gate |-> phase == gate_ptr);
  a_ainv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ainv_valid && !ainv_ready |=> ainv_valid && $stable(
      ainv
  ));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));
  a_op_current :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> op == prog_entry(pc[phase]));
  a_ldl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |-> ldl_room);
  a_ldl_present :
  assert property (@(posedge clk) disable iff (!rst_n) ainv_valid |-> ldl_valid);
  a_ldl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ainv_valid && !ainv_ready |=> $stable(
      ainv_ldl
  ));
  a_a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy[alloc_ptr]);
`endif

endmodule
