module olm_wstore_dl_fv
  import olm_pkg::*;
#(
    // three groups in nine slots of two rows of one slice
    localparam cfg_t CFG = '{
        num_ant: 8,
        ant_per_beat: 4,
        num_layer: 1,
        sample_w: 16,
        max_prb: 12,
        prb_per_group: 4,
        num_job: 16,
        gram_acc_w: 48,
        mant_w: 24,
        ws_slots: 4,
        dl_ws_slots: 9,
        out_fifo_depth: 512,
        dl_inflight_default: 8,
        kbest_layers: 4,
        kbest_survivors: 8,
        kbest_children: 4
    },
    localparam int unsigned ROW_IDX_W = olm_sizes(CFG).ws_row_idx_w
) (
    input logic                                   clk,
    input logic                                   rst_in_n,
    input logic                       [SYM_W-1:0] dl_switch_in,
    input logic                                   cm_hdr_valid,
    input commit_hdr_t                            cm_hdr,
    input logic                                   cm_row_valid,
    input olm_cfg#(CFG)::commit_row_t             cm_row,
    input logic                                   acc_valid,
    input srs_acc_t                               acc,
    input logic                                   occ_valid,
    input dl_occ_t                                occ
);

  localparam int unsigned NUM_GROUP = olm_sizes(CFG).max_group;
  localparam int unsigned NUM_ROW = olm_sizes(CFG).ws_rows_per_slot;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned SEQ_W = TAG_W - ROW_IDX_W;
  localparam int unsigned PIPE = NUM_ROW + 3;
  localparam logic [SYM_TIME_W-1:0] TIME_MOD = SYM_TIME_W'(SYM_TIME_MOD);
  localparam logic [SYM_TIME_W-1:0] TIME_HALF = SYM_TIME_W'(SYM_TIME_MOD / 2);

  // reset in the first cycle, later whenever the solver chooses
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q && rst_in_n;

  // DL_SWITCH is set while no traffic runs, so it is a constant of the proof
  logic [SYM_W-1:0] dl_switch;

  always_ff @(posedge clk) begin
    if (init_q) begin
      dl_switch <= dl_switch_in;
    end
  end

  logic                    cm_hdr_ready;
  logic                    cm_row_ready;
  logic                    cm_done_valid;
  commit_status_e          cm_done_status;
  logic                    occ_rsp_valid;
  dl_occ_rsp_t             occ_rsp;
  logic                    pf_row_valid;
  olm_cfg #(CFG)::pf_row_t pf_row;
  dl_sw_evt_t              sw_evt;

  olm_wstore_dl #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dl_switch     (dl_switch),
      .cm_hdr_valid  (cm_hdr_valid),
      .cm_hdr_ready  (cm_hdr_ready),
      .cm_hdr        (cm_hdr),
      .cm_row_valid  (cm_row_valid),
      .cm_row_ready  (cm_row_ready),
      .cm_row        (cm_row),
      .cm_done_valid (cm_done_valid),
      .cm_done_status(cm_done_status),
      .acc_valid     (acc_valid),
      .acc           (acc),
      .occ_valid     (occ_valid),
      .occ           (occ),
      .occ_rsp_valid (occ_rsp_valid),
      .occ_rsp       (occ_rsp),
      .pf_row_valid  (pf_row_valid),
      .pf_row        (pf_row),
      .sw_evt        (sw_evt)
  );

  function automatic logic [SYM_TIME_W-1:0] time_of(logic [SLOT_W-1:0] slot,
                                                    logic [SYM_W-1:0] symbol);
    return SYM_TIME_W'(slot) * SYM_TIME_W'(14) + SYM_TIME_W'(symbol);
  endfunction

  // Slot numbers are kept to the four on either side of the wrap, because the solver does not
  // finish the symbol-time arithmetic on free 16-bit slots. The unit tests cover the rest.
  function automatic logic near_wrap(logic [SLOT_W-1:0] slot);
    return slot[SLOT_W-1:2] == '0 || slot[SLOT_W-1:2] == '1;
  endfunction

  // senders: commits numbered at the header, rows tagged with the number and the row index
  logic                        live_q;
  logic                        hdr_wait_q;
  commit_hdr_t                 hdr_last_q;
  logic                        row_wait_q;
  logic        [ROW_IDX_W-1:0] row_last_q;
  logic        [    TAG_W-1:0] row_tag_last_q;
  logic        [ROW_IDX_W-1:0] row_count_q;
  logic        [    SEQ_W-1:0] seq_q;
  logic        [    SEQ_W-1:0] cm_seq_q;
  logic        [  GROUP_W-1:0] cm_group_q;
  logic        [   SLOT_W-1:0] cm_slot_q;
  logic        [    SYM_W-1:0] cm_symbol_q;
  logic                        cm_busy_q;
  logic                        land_q;
  logic        [          4:0] gap_q;
  logic                        row_done;

  assign row_done = cm_row_valid && cm_row_ready && cm_row.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= 1'b0;
      hdr_wait_q  <= 1'b0;
      row_wait_q  <= 1'b0;
      row_count_q <= '0;
      seq_q       <= '0;
      cm_seq_q    <= '0;
      cm_group_q  <= '0;
      cm_slot_q   <= '0;
      cm_symbol_q <= '0;
      cm_busy_q   <= 1'b0;
      land_q      <= 1'b0;
      gap_q       <= '1;
    end else begin
      live_q     <= 1'b1;
      hdr_wait_q <= cm_hdr_valid && !cm_hdr_ready;
      row_wait_q <= cm_row_valid && !cm_row_ready;
      land_q     <= row_done;
      if (cm_hdr_valid && cm_hdr_ready) begin
        row_count_q <= '0;
        seq_q       <= seq_q + 1'b1;
        cm_seq_q    <= seq_q;
        cm_group_q  <= cm_hdr.group;
        cm_slot_q   <= cm_hdr.slot;
        cm_symbol_q <= cm_hdr.symbol;
        cm_busy_q   <= 1'b1;
      end else if (cm_row_valid && cm_row_ready) begin
        row_count_q <= row_count_q + 1'b1;
      end
      if (land_q) begin
        cm_busy_q <= 1'b0;
      end
      if (occ_valid && occ.fetch) begin
        gap_q <= 5'd1;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    hdr_last_q     <= cm_hdr;
    row_last_q     <= cm_row.row;
    row_tag_last_q <= cm_row.data[TAG_W-1:0];
  end

  always_comb begin
    assume (dl_switch >= 4'd1 && dl_switch <= 4'd14);
    assume (cm_hdr.dir == DIR_DL);
    assume (cm_hdr.group < GROUP_W'(NUM_GROUP));
    assume (cm_hdr.symbol < 4'd14);
    assume (acc.group < GROUP_W'(NUM_GROUP));
    assume (acc.symbol < 4'd14);
    assume (occ.group < GROUP_W'(NUM_GROUP));
    assume (occ.symbol < 4'd14);
    assume (near_wrap(acc.slot) && near_wrap(occ.slot) && near_wrap(cm_hdr.slot));
    assume (cm_row.row == row_count_q);
    assume (cm_row.last == (row_count_q == ROW_IDX_W'(NUM_ROW - 1)));
    assume (cm_row.data[TAG_W-1:0] == {cm_seq_q, row_count_q});
    assume (!(occ_valid && occ.fetch) || gap_q >= 5'(DL_OCC_SPACING));
    if (rst_n && live_q) begin
      assume (!hdr_wait_q || (cm_hdr_valid && cm_hdr == hdr_last_q));
      assume (!row_wait_q || (cm_row_valid && cm_row.row == row_last_q &&
        cm_row.data[TAG_W-1:0] == row_tag_last_q));
    end
  end

  // reference of the switch rule, deciding the events of the cycle before in port order
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [SYM_W-1:0]  symbol;
    logic              load;
    logic [SEQ_W-1:0]  seq;
  } ref_ver_t;

  ref_ver_t [ NUM_GROUP-1:0] cur_q;
  ref_ver_t [ NUM_GROUP-1:0] pend_q;
  ref_ver_t [ NUM_GROUP-1:0] cur_next;
  ref_ver_t [ NUM_GROUP-1:0] pend_next;
  logic                      acc_d_q;
  srs_acc_t                  acc_d;
  logic                      occ_d_q;
  dl_occ_t                   occ_d;
  logic                      exp_promote;
  logic                      exp_cancel;
  logic                      exp_hit;
  dl_ver_t                   exp_ver;
  logic                      exp_fetch;
  logic     [     SEQ_W-1:0] exp_seq;
  ref_ver_t                  occ_pend;
  logic     [SYM_TIME_W-1:0] act;
  logic     [SYM_TIME_W-1:0] occ_time;
  logic     [SYM_TIME_W-1:0] since;

  always_comb begin
    cur_next    = cur_q;
    pend_next   = pend_q;
    exp_promote = 1'b0;
    exp_cancel  = 1'b0;

    if (acc_d_q) begin
      exp_cancel = pend_q[acc_d.group].valid;
      pend_next[acc_d.group] = '{
          valid: 1'b1,
          slot: acc_d.slot,
          symbol: acc_d.symbol,
          load: 1'b0,
          seq: '0
      };
    end

    occ_pend = pend_next[occ_d.group];
    act = time_of(occ_pend.slot, occ_pend.symbol) + SYM_TIME_W'(dl_switch);
    if (act >= TIME_MOD) begin
      act = act - TIME_MOD;
    end
    occ_time = time_of(occ_d.slot, occ_d.symbol);
    since = (occ_time >= act) ? occ_time - act : occ_time + TIME_MOD - act;
    if (occ_d_q && occ_pend.valid && since < TIME_HALF) begin
      exp_promote = 1'b1;
      cur_next[occ_d.group] = occ_pend;
      pend_next[occ_d.group] = '0;
    end
    exp_hit = cur_next[occ_d.group].valid && cur_next[occ_d.group].load;
    exp_ver = '0;
    if (cur_next[occ_d.group].valid) begin
      exp_ver = '{
          valid: 1'b1,
          slot: cur_next[occ_d.group].slot,
          symbol: cur_next[occ_d.group].symbol
      };
    end
    exp_seq   = cur_next[occ_d.group].seq;
    exp_fetch = occ_d_q && occ_d.fetch && exp_hit;

    if (land_q) begin
      if (pend_next[cm_group_q].valid && pend_next[cm_group_q].slot == cm_slot_q &&
          pend_next[cm_group_q].symbol == cm_symbol_q) begin
        pend_next[cm_group_q].load = 1'b1;
        pend_next[cm_group_q].seq  = cm_seq_q;
      end else if (cur_next[cm_group_q].valid && cur_next[cm_group_q].slot == cm_slot_q &&
          cur_next[cm_group_q].symbol == cm_symbol_q) begin
        cur_next[cm_group_q].load = 1'b1;
        cur_next[cm_group_q].seq  = cm_seq_q;
      end
    end
  end

  // expected answers, events and rows
  logic                rsp_q;
  logic                hit_q;
  dl_ver_t             ver_q;
  logic                promote_q;
  logic                cancel_q;
  logic                done_q;
  logic    [ PIPE-1:0] fetch_pipe_q;
  logic    [SEQ_W-1:0] fetch_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q        <= '0;
      pend_q       <= '0;
      acc_d_q      <= 1'b0;
      acc_d        <= '0;
      occ_d_q      <= 1'b0;
      occ_d        <= '0;
      rsp_q        <= 1'b0;
      hit_q        <= 1'b0;
      ver_q        <= '0;
      promote_q    <= 1'b0;
      cancel_q     <= 1'b0;
      done_q       <= 1'b0;
      fetch_pipe_q <= '0;
      fetch_seq_q  <= '0;
    end else begin
      cur_q   <= cur_next;
      pend_q  <= pend_next;
      acc_d_q <= acc_valid;
      occ_d_q <= occ_valid;
      if (acc_valid) begin
        acc_d <= acc;
      end
      if (occ_valid) begin
        occ_d <= occ;
      end
      rsp_q        <= occ_d_q;
      hit_q        <= exp_hit;
      ver_q        <= exp_ver;
      promote_q    <= exp_promote;
      cancel_q     <= exp_cancel;
      done_q       <= land_q;
      fetch_pipe_q <= {fetch_pipe_q[PIPE-2:0], exp_fetch};
      if (exp_fetch) begin
        fetch_seq_q <= exp_seq;
      end
    end
  end

  logic rows_due;
  logic [ROW_IDX_W-1:0] row_due;

  always_comb begin
    rows_due = 1'b0;
    row_due  = '0;
    for (int r = 0; r < NUM_ROW; r++) begin
      if (fetch_pipe_q[r+2]) begin
        rows_due = 1'b1;
        row_due  = ROW_IDX_W'(r);
      end
    end
  end

  // answers and events against the reference
  f_rsp :
  assert property (@(posedge clk) !rst_n || (occ_rsp_valid == rsp_q &&
    (!rsp_q || (occ_rsp.hit == hit_q && occ_rsp.ver == ver_q))));
  f_evt :
  assert property (@(posedge clk)
    !rst_n || (sw_evt.promote == promote_q && sw_evt.cancel == cancel_q));
  f_done :
  assert property (@(posedge clk)
    !rst_n || (cm_done_valid == done_q && cm_done_status == CM_PUBLISHED));

  // every fetched row is the row of the group's current version at the occurrence, never of a
  // pending one, in consecutive cycles from DL_FETCH_LAT cycles after the occurrence
  f_rows :
  assert property (@(posedge clk) !rst_n || (pf_row_valid == rows_due && (!rows_due ||
    (pf_row.row == row_due && pf_row.data[TAG_W-1:0] == {fetch_seq_q, row_due}))));

`ifdef FV_COVER
  c_promote_meets_commit :
  cover property (@(posedge clk) rst_n && u_dut.land && u_dut.u_switch.land_promoted && u_dut.u_switch.land_cur);
  c_fetch_replaced :
  cover property (@(posedge clk) rst_n && u_dut.held_valid && pf_row_valid);
  c_cancel_loaded :
  cover property (@(posedge clk) rst_n && u_dut.cancel && u_dut.free_valid[0]);
  c_held_reused :
  cover property (@(posedge clk) rst_n && cm_hdr_valid && cm_hdr_ready &&
    u_dut.pick_slot == u_dut.rd_slot_q && !u_dut.holding && fetch_pipe_q[PIPE-1]);
  c_acc_and_promote :
  cover property (@(posedge clk)
    rst_n && acc_d_q && occ_d_q && acc_d.group == occ_d.group && exp_promote);
`else
  // induction strengthening: the bank's table, RAM and pipeline against the reference
  function automatic logic [TAG_W-1:0] word(int unsigned slot, int unsigned row);
    return u_dut.u_port.g_slice[0].u_ram.mem[slot*NUM_ROW+row];
  endfunction

  logic [NUM_GROUP-1:0] table_ok;
  logic [NUM_GROUP-1:0] data_ok;
  logic [  NUM_ROW-1:0] commit_ok;
  logic [  NUM_ROW-1:0] fetch_ok;
  logic                 event_ok;
  logic                 commit_state_ok;
  logic                 fetch_state_ok;

  for (genvar g = 0; g < NUM_GROUP; g++) begin : g_ref
    assign table_ok[g] = u_dut.u_switch.table_q[g].cur_ver == {cur_q[g].valid, cur_q[g].slot,
        cur_q[g].symbol} && u_dut.u_switch.table_q[g].cur_load == cur_q[g].load &&
        u_dut.u_switch.table_q[g].pend_ver == {pend_q[g].valid, pend_q[g].slot, pend_q[g].symbol} &&
        u_dut.u_switch.table_q[g].pend_load == pend_q[g].load && (cur_q[g].valid || cur_q[g] == '0) &&
        (pend_q[g].valid || pend_q[g] == '0) && (cur_q[g].load || cur_q[g].seq == '0) &&
        (pend_q[g].load || pend_q[g].seq == '0) && near_wrap(
        cur_q[g].slot
    ) && near_wrap(
        pend_q[g].slot
    ) && cur_q[g].symbol < 4'd14 && pend_q[g].symbol < 4'd14;
    assign data_ok[g] = (!cur_q[g].load || (word(
        u_dut.u_switch.table_q[g].cur_slot, 0
    ) == {cur_q[g].seq, 1'b0} && word(
        u_dut.u_switch.table_q[g].cur_slot, 1
    ) == {cur_q[g].seq, 1'b1})) && (!pend_q[g].load || (word(
        u_dut.u_switch.table_q[g].pend_slot, 0
    ) == {pend_q[g].seq, 1'b0} && word(
        u_dut.u_switch.table_q[g].pend_slot, 1
    ) == {pend_q[g].seq, 1'b1}));
  end

  for (genvar r = 0; r < NUM_ROW; r++) begin : g_rows
    assign commit_ok[r] = u_dut.state_q == 2'd0 || (u_dut.state_q == 2'd1 &&
        u_dut.wr_row_q <= ROW_IDX_W'(r)) || word(
        u_dut.new_slot_q, r
    ) == {cm_seq_q, ROW_IDX_W'(r)};
    assign fetch_ok[r] = !u_dut.holding || word(u_dut.rd_slot_q, r) == {fetch_seq_q, ROW_IDX_W'(r)};
  end

  assign event_ok = u_dut.u_switch.acc_valid_q == acc_d_q && u_dut.u_switch.occ_valid_q == occ_d_q &&
      (!acc_d_q || (u_dut.u_switch.acc_q == acc_d && u_dut.u_switch.acc_time_q == time_of(
      acc_d.slot, acc_d.symbol
  ))) && (!occ_d_q || (u_dut.u_switch.occ_group_q == occ_d.group && u_dut.u_switch.occ_fetch_q ==
                       occ_d.fetch && u_dut.u_switch.occ_rel_q == (SYM_TIME_W + 1)'(time_of(
      occ_d.slot, occ_d.symbol
  )) - (SYM_TIME_W + 1)'(dl_switch))) && (occ_d.symbol < 4'd14) && (acc_d.symbol < 4'd14) &&
      occ_d.group < GROUP_W'(NUM_GROUP) && acc_d.group < GROUP_W'(NUM_GROUP) && near_wrap(
      occ_d.slot
  ) && near_wrap(
      acc_d.slot
  ) && near_wrap(
      cm_slot_q
  ) && u_dut.rsp_valid_q == rsp_q && (!occ_d_q || !occ_d.fetch || gap_q == 5'd1);

  assign commit_state_ok = (u_dut.state_q != 2'd0) == cm_busy_q && land_q == (u_dut.state_q ==
      2'd2) && (u_dut.state_q != 2'd1 || u_dut.wr_row_q == row_count_q) &&
      (!cm_busy_q || (u_dut.hdr_group_q == cm_group_q && u_dut.hdr_slot_q == cm_slot_q &&
      u_dut.hdr_symbol_q == cm_symbol_q)) && cm_group_q < GROUP_W'(NUM_GROUP) &&
      cm_symbol_q < 4'd14 && (cm_busy_q || row_count_q == '0) && u_dut.state_q != 2'd3;

  assign fetch_state_ok = u_dut.fetch_q == fetch_pipe_q[0] &&
      u_dut.rd_busy_q == |fetch_pipe_q[NUM_ROW:1] && u_dut.out_valid_q == rows_due &&
      (!u_dut.rd_busy_q || u_dut.rd_row_q == ROW_IDX_W'(fetch_pipe_q[2])) &&
      (!u_dut.out_valid_q || u_dut.u_port.g_slice[0].u_ram.tag_q == {fetch_seq_q, row_due}) &&
      ((fetch_pipe_q & (fetch_pipe_q - 1'b1)) == '0) && (fetch_pipe_q == '0 || 32'(gap_q) <= PIPE + 1) && (!fetch_pipe_q[0] || gap_q == 5'd2) &&
      (!fetch_pipe_q[1] || gap_q == 5'd3) && (!fetch_pipe_q[2] || gap_q == 5'd4) &&
      (!fetch_pipe_q[3] || gap_q == 5'd5) && (!fetch_pipe_q[4] || gap_q == 5'd6);

  f_table :
  assert property (@(posedge clk) !rst_n || &table_ok);
  f_data :
  assert property (@(posedge clk) !rst_n || &data_ok);
  f_commit :
  assert property (@(posedge clk) !rst_n || &commit_ok);
  f_fetch :
  assert property (@(posedge clk) !rst_n || &fetch_ok);
  f_event :
  assert property (@(posedge clk) !rst_n || event_ok);
  f_commit_state :
  assert property (@(posedge clk) !rst_n || commit_state_ok);
  f_fetch_state :
  assert property (@(posedge clk) !rst_n || fetch_state_ok);
`endif

endmodule
