module olm_wform
  import olm_pkg::*;
  import olm_wform_pkg::*;
#(
    parameter cfg_t CFG   = CFG_DEFAULT,
    parameter type  cmd_t = wform_cmd_t,
    parameter type  rsp_t = wform_rsp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // the downlink power limit is the only field used, and the downlink is not built
    // verilator lint_off UNUSEDSIGNAL
    input  ctrl_t                           ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            cmd_valid,
    output logic                            cmd_ready,
    input  cmd_t                            cmd,
    output logic                            rsp_valid,
    input  logic                            rsp_ready,
    output rsp_t                            rsp,
    input  logic                            ainv_valid,
    output logic                            ainv_ready,
    input  ainv_row_t                       ainv,
    output logic                            hb_req_valid,
    input  logic                            hb_req_ready,
    output logic           [   HBUF_AW-1:0] hb_req_addr,
    input  logic                            hb_rsp_valid,
    input  logic           [ANT_BEAT_W-1:0] hb_rsp_data,
    output logic                            cm_hdr_valid,
    input  logic                            cm_hdr_ready,
    output commit_hdr_t                     cm_hdr,
    output logic                            cm_row_valid,
    input  logic                            cm_row_ready,
    output commit_row_t                     cm_row,
    input  logic                            cm_done_valid,
    input  commit_status_e                  cm_done_status
);

  localparam int unsigned NUM_HALF = 2;
  localparam int unsigned FORM_DEPTH = 4;
  localparam int unsigned END_DEPTH = 2;
  localparam int unsigned HROW_W = $clog2(H_ROWS_PER_JOB);
  localparam int unsigned HRAM_AW = $clog2(NUM_HALF * STEPS_PER_ROW);

  if (CFG.num_ant != NUM_ANT || CFG.num_layer != NUM_LAYER || CFG.mant_w != MANT_W)
  begin : g_cfg_check
    $error("olm_wform is built for the default configuration");
  end

  // commands: FORM and the retire commands queue separately
  logic form_in_valid;
  logic form_in_ready;
  logic form_valid;
  logic form_ready;
  cmd_t form_cmd;
  logic end_in_valid;
  logic end_in_ready;
  logic end_valid;
  logic end_ready;
  retire_t end_in;
  retire_t end_cmd;
  logic [$clog2(FORM_DEPTH+1)-1:0] form_count;
  logic [$clog2(END_DEPTH+1)-1:0] end_count;

  assign end_in = '{rob: cmd.rob, op: cmd.op};

  // nothing is accepted until the first cycle after reset
  logic alive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  assign form_in_valid = alive && cmd_valid && cmd.op == WF_FORM;
  assign end_in_valid  = alive && cmd_valid && cmd.op != WF_FORM;
  assign cmd_ready     = alive && ((cmd.op == WF_FORM) ? form_in_ready : end_in_ready);

  olm_fifo #(
      .T    (cmd_t),
      .DEPTH(FORM_DEPTH)
  ) u_form_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (form_in_valid),
      .in_ready (form_in_ready),
      .in_data  (cmd),
      .out_valid(form_valid),
      .out_ready(form_ready),
      .out_data (form_cmd),
      .count    (form_count)
  );

  olm_fifo #(
      .T    (retire_t),
      .DEPTH(END_DEPTH)
  ) u_end_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_in_valid),
      .in_ready (end_in_ready),
      .in_data  (end_in),
      .out_valid(end_valid),
      .out_ready(end_ready),
      .out_data (end_cmd),
      .count    (end_count)
  );

  // local H halves
  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_LOADING,
    HALF_LOADED,
    HALF_COMPUTE
  } half_state_e;

  half_state_e                  half_state    [NUM_HALF];
  cmd_t                         half_cmd      [NUM_HALF];
  logic                         load_ptr;
  logic                         compute_ptr;

  logic                         load_busy;
  logic                         load_done;
  logic                         load_wr_valid;
  logic        [    HROW_W-1:0] load_wr_row;
  logic        [ANT_BEAT_W-1:0] load_wr_data;

  assign form_ready = form_valid && !load_busy && half_state[load_ptr] == HALF_FREE;

  olm_gram_load u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (form_ready),
      .hslot       (form_cmd.hslot),
      .busy        (load_busy),
      .done        (load_done),
      .hb_req_valid(hb_req_valid),
      .hb_req_ready(hb_req_ready),
      .hb_req_addr (hb_req_addr),
      .hb_rsp_valid(hb_rsp_valid),
      .hb_rsp_data (hb_rsp_data),
      .wr_valid    (load_wr_valid),
      .wr_row      (load_wr_row),
      .wr_data     (load_wr_data)
  );

  // A^-1 halves
  logic        [NUM_HALF-1:0] ainv_full;
  logic        [   JOB_W-1:0] ainv_rob  [NUM_HALF];
  logic signed [   EXP_W-1:0] ainv_rexp [NUM_HALF] [NUM_LAYER];
  logic                       ainv_ptr;
  logic                       ainv_take;

  assign ainv_ready = alive && !ainv_full[ainv_ptr];
  assign ainv_take  = ainv_valid && ainv_ready;

  always_ff @(posedge clk) begin
    if (ainv_take) begin
      ainv_rexp[ainv_ptr][ainv.row] <= ainv.rexp;
      ainv_rob[ainv_ptr]            <= ainv.rob;
    end
  end

  // compute sequence: 16 rows of eight steps
  logic                    run;
  logic                    run_last;
  logic                    run_half;
  logic                    run_abuf;
  logic     [ LAYER_W-1:0] run_row;
  logic     [  STEP_W-1:0] run_step;
  row_tag_t                run_tag;
  logic     [LAYERS_W-1:0] run_layers;
  logic                    start;
  logic                    compute_abuf;
  logic                    alloc_ready;
  logic                    alloc_rbuf;

  assign run_last = run && run_row == LAYER_W'(NUM_LAYER - 1)
                 && run_step == STEP_W'(STEPS_PER_ROW - 1);
  assign start    = half_state[compute_ptr] == HALF_LOADED && ainv_full[compute_abuf]
                 && alloc_ready && (!run || run_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ptr     <= 1'b0;
      compute_ptr  <= 1'b0;
      ainv_ptr     <= 1'b0;
      compute_abuf <= 1'b0;
      ainv_full    <= '0;
      for (int h = 0; h < NUM_HALF; h++) begin
        half_state[h] <= HALF_FREE;
      end
    end else begin
      if (form_ready) begin
        half_state[load_ptr] <= HALF_LOADING;
      end
      if (load_done) begin
        half_state[load_ptr] <= HALF_LOADED;
        load_ptr             <= !load_ptr;
      end
      if (ainv_take && ainv.last) begin
        ainv_full[ainv_ptr] <= 1'b1;
        ainv_ptr            <= !ainv_ptr;
      end
      if (run_last) begin
        half_state[run_half] <= HALF_FREE;
        ainv_full[run_abuf]  <= 1'b0;
      end
      if (start) begin
        half_state[compute_ptr] <= HALF_COMPUTE;
        compute_ptr             <= !compute_ptr;
        compute_abuf            <= !compute_abuf;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (form_ready) begin
      half_cmd[load_ptr] <= form_cmd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run        <= 1'b0;
      run_half   <= 1'b0;
      run_abuf   <= 1'b0;
      run_row    <= '0;
      run_step   <= '0;
      run_layers <= '0;
      run_tag    <= '0;
    end else if (start) begin
      run             <= 1'b1;
      run_half        <= compute_ptr;
      run_abuf        <= compute_abuf;
      run_row         <= '0;
      run_step        <= '0;
      run_layers      <= half_cmd[compute_ptr].layers;
      run_tag.rbuf    <= alloc_rbuf;
      run_tag.reg_val <= half_cmd[compute_ptr].reg_val;
      run_tag.bexp    <= half_cmd[compute_ptr].bexp;
    end else if (run) begin
      run_step <= run_step + 1'b1;
      if (run_step == STEP_W'(STEPS_PER_ROW - 1)) begin
        run_row <= run_row + 1'b1;
      end
      if (run_last) begin
        run <= 1'b0;
      end
    end
  end

  // local copy of H, split by layer parity and antenna half
  logic [HRAM_AW-1:0]    hram_waddr;
  logic [HRAM_AW-1:0]    hram_raddr;
  logic [ANT_BEAT_W-1:0] hram_rdata [2][BEATS_PER_SC];

  assign hram_waddr = {load_ptr, load_wr_row[HROW_W-1:2]};
  assign hram_raddr = {run_half, run_step};

  for (genvar l = 0; l < 2; l++) begin : g_parity
    for (genvar h = 0; h < BEATS_PER_SC; h++) begin : g_half
      olm_ram_1r1w #(
          .DEPTH(NUM_HALF * STEPS_PER_ROW),
          .WIDTH(ANT_BEAT_W)
      ) u_hram (
          .clk  (clk),
          .we   (load_wr_valid && load_wr_row[1:0] == {1'(l), 1'(h)}),
          .waddr(hram_waddr),
          .wdata(load_wr_data),
          .re   (run),
          .raddr(hram_raddr),
          .rdata(hram_rdata[l][h])
      );
    end
  end

  // A^-1 rows
  logic [MROW_W-1:0] aram_rdata;

  olm_ram_1r1w #(
      .DEPTH(NUM_HALF * NUM_LAYER),
      .WIDTH(MROW_W)
  ) u_aram (
      .clk  (clk),
      .we   (ainv_take),
      .waddr({ainv_ptr, ainv.row}),
      .wdata(ainv.data),
      .re   (run),
      .raddr({run_abuf, run_row}),
      .rdata(aram_rdata)
  );

  // operands, one cycle after the reads
  logic                    op_valid;
  mac_tag_t                op_tag;
  logic     [  STEP_W-1:0] op_step;
  logic     [LAYERS_W-1:0] op_layers;
  logic     [ MCPLX_W-1:0] coef_even;
  logic     [ MCPLX_W-1:0] coef_odd;
  logic     [LAYERS_W-1:0] col_even;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= run;
    end
  end

  always_ff @(posedge clk) begin
    op_tag.row        <= run_tag;
    op_tag.row.row    <= run_row;
    op_tag.row.active <= {1'b0, run_row} < run_layers;
    op_tag.row.rexp   <= ainv_rexp[run_abuf][run_row];
    op_tag.first      <= run_step == '0;
    op_tag.last       <= run_step == STEP_W'(STEPS_PER_ROW - 1);
    op_step           <= run_step;
    op_layers         <= run_layers;
  end

  // columns at or above the layer count are stale
  assign col_even = LAYERS_W'({op_step, 1'b0});
  assign coef_even = (col_even < op_layers) ? aram_rdata[2*MCPLX_W*op_step+:MCPLX_W] : '0;
  assign coef_odd  = (col_even + 1'b1 < op_layers)
                   ? aram_rdata[2*MCPLX_W*op_step+MCPLX_W+:MCPLX_W] : '0;

  mac_tag_t mac_tag;

  always_comb begin
    mac_tag          = op_tag;
    mac_tag.row.diag = aram_rdata[MCPLX_W*op_tag.row.row+:MANT_W];
  end

  // multipliers, row exponent and sideband
  logic                    row_valid;
  row_tag_t                row_tag;
  logic signed [ACC_W-1:0] row_re    [NUM_ANT];
  logic signed [ACC_W-1:0] row_im    [NUM_ANT];

  olm_wform_mac u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid),
      .in_tag   (mac_tag),
      .coef_even(coef_even),
      .coef_odd (coef_odd),
      .h_even   ({hram_rdata[0][1], hram_rdata[0][0]}),
      .h_odd    ({hram_rdata[1][1], hram_rdata[1][0]}),
      .row_valid(row_valid),
      .row_tag  (row_tag),
      .row_re   (row_re),
      .row_im   (row_im)
  );

  logic                       wr_valid;
  logic                       wr_rbuf;
  logic        [ LAYER_W-1:0] wr_row;
  logic        [WS_ROW_W-1:0] wr_data;
  logic                       pack_side_valid;
  row_tag_t                   pack_side_tag;
  logic signed [  TEXP_W-1:0] pack_side_texp;

  olm_wform_pack u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_valid (row_valid),
      .row_tag   (row_tag),
      .row_re    (row_re),
      .row_im    (row_im),
      .wr_valid  (wr_valid),
      .wr_rbuf   (wr_rbuf),
      .wr_row    (wr_row),
      .wr_data   (wr_data),
      .side_valid(pack_side_valid),
      .side_tag  (pack_side_tag),
      .side_texp (pack_side_texp)
  );

  logic                      side_valid;
  logic                      side_rbuf;
  logic        [LAYER_W-1:0] side_row;
  side_entry_t               side_entry;

  olm_wform_side u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_side_valid),
      .in_tag   (pack_side_tag),
      .in_texp  (pack_side_texp),
      .out_valid(side_valid),
      .out_rbuf (side_rbuf),
      .out_row  (side_row),
      .out_entry(side_entry)
  );

  // result buffers, commit and responses
  olm_wform_result #(
      .cmd_t(cmd_t),
      .rsp_t(rsp_t)
  ) u_result (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_ready   (alloc_ready),
      .alloc_rbuf    (alloc_rbuf),
      .alloc         (start),
      .alloc_cmd     (half_cmd[compute_ptr]),
      .wr_valid      (wr_valid),
      .wr_rbuf       (wr_rbuf),
      .wr_row        (wr_row),
      .wr_data       (wr_data),
      .side_valid    (side_valid),
      .side_rbuf     (side_rbuf),
      .side_row      (side_row),
      .side_entry    (side_entry),
      .retire_valid  (end_valid),
      .retire_ready  (end_ready),
      .retire_cmd    (end_cmd),
      .rsp_valid     (rsp_valid),
      .rsp_ready     (rsp_ready),
      .rsp           (rsp),
      .cm_hdr_valid  (cm_hdr_valid),
      .cm_hdr_ready  (cm_hdr_ready),
      .cm_hdr        (cm_hdr),
      .cm_row_valid  (cm_row_valid),
      .cm_row_ready  (cm_row_ready),
      .cm_row        (cm_row),
      .cm_done_valid (cm_done_valid),
      .cm_done_status(cm_done_status)
  );

`ifndef SYNTHESIS
  logic [LAYER_W-1:0] ainv_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ainv_count <= '0;
    end else if (ainv_take) begin
      ainv_count <= ainv.last ? '0 : ainv_count + 1'b1;
    end
  end

  a_ainv_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) ainv_take |-> ainv.row == ainv_count);
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_form_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    form_in_valid |-> 32'(form_count) < FORM_DEPTH);
  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_in_valid |-> 32'(end_count) < END_DEPTH);
  a_uplink_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd.op == WF_FORM |-> cmd.dir == DIR_UL);
  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> cmd.op inside {WF_FORM, WF_COMMIT, WF_DISCARD});
  a_layers_range :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> 32'(cmd.layers) <= NUM_LAYER);
  a_ainv_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ainv_take |-> ainv.last == (ainv.row == LAYER_W'(NUM_LAYER - 1)));
  a_ainv_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> ainv_rob[compute_abuf] == half_cmd[compute_ptr].rob);
  a_load_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_wr_valid |-> half_state[load_ptr] == HALF_LOADING);
`endif

endmodule
