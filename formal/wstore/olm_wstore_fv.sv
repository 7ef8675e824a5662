module olm_wstore_fv
  import olm_pkg::*;
#(
    // three groups in four slots of two rows of one slice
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
    input logic                                     clk,
    input logic                                     rst_in_n,
    input logic                       [       23:0] hold_timeout_in,
    input logic                                     cm_hdr_valid,
    input commit_hdr_t                              cm_hdr,
    input logic                                     cm_row_valid,
    input olm_cfg#(CFG)::commit_row_t               cm_row,
    input logic                                     pf_req_valid,
    input pf_req_t                                  pf_req,
    input logic                                     rd_valid,
    input ul_tag_t                                  rd_tag,
    input logic                       [GROUP_W-1:0] watch_group_in,
    input logic                       [ SLOT_W-1:0] watch_slot_in,
    input logic                       [  SYM_W-1:0] watch_symbol_in
);

  localparam dir_e DIR = DIR_UL;
  localparam int unsigned NUM_GROUP = olm_sizes(CFG).max_group;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned SEQ_W = 6;

  // reset in the first cycle, later whenever the solver chooses
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q && rst_in_n;

  // watched commit and the timeout register are constants
  logic [GROUP_W-1:0] watch_group;
  logic [ SLOT_W-1:0] watch_slot;
  logic [  SYM_W-1:0] watch_symbol;
  logic [       23:0] hold_timeout;

  always_ff @(posedge clk) begin
    if (init_q) begin
      watch_group  <= watch_group_in;
      watch_slot   <= watch_slot_in;
      watch_symbol <= watch_symbol_in;
      hold_timeout <= hold_timeout_in;
    end
  end

  logic                                  cm_hdr_ready;
  logic                                  cm_row_ready;
  logic                                  cm_done_valid;
  commit_status_e                        cm_done_status;
  logic                                  pf_req_ready;
  logic                                  pf_row_valid;
  olm_cfg #(CFG)::pf_row_t               pf_row;
  logic                                  pub_valid;
  pub_t                                  pub;
  logic                                  timeout_valid;
  logic                    [GROUP_W-1:0] timeout_group;

  olm_wstore #(
      .CFG(CFG),
      .DIR(DIR)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hold_timeout  (hold_timeout),
      .cm_hdr_valid  (cm_hdr_valid),
      .cm_hdr_ready  (cm_hdr_ready),
      .cm_hdr        (cm_hdr),
      .cm_row_valid  (cm_row_valid),
      .cm_row_ready  (cm_row_ready),
      .cm_row        (cm_row),
      .cm_done_valid (cm_done_valid),
      .cm_done_status(cm_done_status),
      .pf_req_valid  (pf_req_valid),
      .pf_req_ready  (pf_req_ready),
      .pf_req        (pf_req),
      .pf_row_valid  (pf_row_valid),
      .pf_row        (pf_row),
      .pub_valid     (pub_valid),
      .pub           (pub),
      .rd_valid      (rd_valid),
      .rd_tag        (rd_tag),
      .timeout_valid (timeout_valid),
      .timeout_group (timeout_group)
  );

  olm_wstore_hazard_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .watch_group (watch_group),
      .watch_slot  (watch_slot),
      .watch_symbol(watch_symbol),
      .cm_hdr_valid(cm_hdr_valid),
      .cm_hdr_ready(cm_hdr_ready),
      .cm_hdr      (cm_hdr),
      .pub_valid   (pub_valid),
      .pub         (pub),
      .rd_valid    (rd_valid),
      .rd_tag      (rd_tag)
  );

  // sender side, valid and data held until accepted
  logic                        live_q;
  logic                        hdr_wait_q;
  commit_hdr_t                 hdr_last_q;
  logic                        row_wait_q;
  logic        [ROW_IDX_W-1:0] row_index_last_q;
  logic        [    TAG_W-1:0] row_tag_last_q;
  logic                        req_wait_q;
  pf_req_t                     req_last_q;
  logic        [ROW_IDX_W-1:0] row_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= 1'b0;
      hdr_wait_q  <= 1'b0;
      row_wait_q  <= 1'b0;
      req_wait_q  <= 1'b0;
      row_count_q <= '0;
    end else begin
      live_q     <= 1'b1;
      hdr_wait_q <= cm_hdr_valid && !cm_hdr_ready;
      row_wait_q <= cm_row_valid && !cm_row_ready;
      req_wait_q <= pf_req_valid && !pf_req_ready;
      if (cm_hdr_valid && cm_hdr_ready) begin
        row_count_q <= '0;
      end else if (cm_row_valid && cm_row_ready) begin
        row_count_q <= row_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    hdr_last_q       <= cm_hdr;
    row_index_last_q <= cm_row.row;
    row_tag_last_q   <= cm_row.data[TAG_W-1:0];
    req_last_q       <= pf_req;
  end

  always_comb begin
    assume (watch_group_in < GROUP_W'(NUM_GROUP));
    assume (watch_group < GROUP_W'(NUM_GROUP));
    assume (cm_hdr.dir == DIR);
    assume (cm_hdr.group < GROUP_W'(NUM_GROUP));
    assume (pf_req.group < GROUP_W'(NUM_GROUP));
    assume (cm_row.row == row_count_q);
    assume (cm_row.last == (row_count_q == ROW_IDX_W'(olm_sizes(CFG).ul_ws_rows_per_slot - 1)));
    if (rst_n && live_q) begin
      assume (!hdr_wait_q || (cm_hdr_valid && cm_hdr == hdr_last_q));
      assume (!row_wait_q || (cm_row_valid && cm_row.row == row_index_last_q &&
        cm_row.data[TAG_W-1:0] == row_tag_last_q));
      assume (!req_wait_q || (pf_req_valid && pf_req == req_last_q));
    end
  end

`ifdef FV_COVER
  // reachability of the cases the proof is about
  logic held_release;

  assign held_release = pub_valid && pub.group == watch_group && u_check.hdr_q.group == watch_group &&
      u_check.hdr_q.slot == watch_slot && u_check.hdr_q.symbol == watch_symbol;

  c_release_first :
  cover property (@(posedge clk) rst_n && held_release && u_check.same_ver && u_check.seen_first_q &&
    !u_check.seen_past_q);
  c_release_past :
  cover property (@(posedge clk) rst_n && held_release && u_check.same_ver && u_check.seen_past_q &&
    !u_check.seen_first_q);
  c_timeout :
  cover property (@(posedge clk) rst_n && timeout_valid && u_check.same_ver);
  c_held :
  cover property (@(posedge clk) rst_n && u_dut.held_valid && !cm_hdr_ready && cm_hdr_valid);
  c_unpublished :
  cover property (@(posedge clk) rst_n && pf_row_valid && !pf_row.ver.valid);
`endif

`ifdef FV_DATA
  // commits numbered in issue order, rows tagged with the number and the row index
  logic [SLOT_W-1:0] seq_q;
  logic [SLOT_W-1:0] cur_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q     <= '0;
      cur_seq_q <= '0;
    end else if (cm_hdr_valid && cm_hdr_ready) begin
      seq_q     <= seq_q + 1'b1;
      cur_seq_q <= seq_q;
    end
  end

  always_comb begin
    assume (cm_hdr.ver == ver_t'{valid: 1'b1, slot: seq_q, idx: 1'b0});
    assume (cm_row.data[TAG_W-1:0] == {cur_seq_q[SEQ_W-1:0], 2'(row_count_q)});
  end

  // induction strengthening, every slot in use holds the tags of its version
  localparam int unsigned NUM_ROW = olm_sizes(CFG).ul_ws_rows_per_slot;

  logic [NUM_GROUP-1:0] mapped_ok;
  logic [  NUM_ROW-1:0] commit_ok;
  logic [  NUM_ROW-1:0] read_ok;
  logic                 out_ok;

  function automatic logic [TAG_W-1:0] tag_of(logic [SLOT_W-1:0] seq, int unsigned row);
    return {seq[SEQ_W-1:0], 2'(row)};
  endfunction

  function automatic logic [TAG_W-1:0] word(int unsigned slot, int unsigned row);
    return u_dut.u_port.g_slice[0].u_ram.mem[slot*NUM_ROW+row];
  endfunction

  for (genvar g = 0; g < NUM_GROUP; g++) begin : g_mapped
    assign mapped_ok[g] = !u_dut.ver_q[g].valid || (word(
        u_dut.ptr_q[g], 0
    ) == tag_of(
        u_dut.ver_q[g].slot, 0
    ) && word(
        u_dut.ptr_q[g], 1
    ) == tag_of(
        u_dut.ver_q[g].slot, 1
    ));
  end

  for (genvar r = 0; r < NUM_ROW; r++) begin : g_rows
    assign commit_ok[r] = u_dut.state_q == 2'd0 ||
        (u_dut.state_q == 2'd1 && u_dut.wr_row_q <= ROW_IDX_W'(r)) ||
        word(
        u_dut.new_slot_q, r
    ) == tag_of(
        u_dut.hdr_q.ver.slot, r
    );
    assign read_ok[r] = !u_dut.rd_read || word(
        u_dut.rd_slot_q, r
    ) == tag_of(
        u_dut.rd_ver_q.slot, r
    );
  end

  assign out_ok = !u_dut.out_valid_q || !u_dut.out_ver_q.valid || u_dut.u_port.g_slice[0].u_ram.tag_q == tag_of(
      u_dut.out_ver_q.slot, 32'(u_dut.out_row_q)
  );

  f_mapped :
  assert property (@(posedge clk) !rst_n || &mapped_ok);
  f_commit :
  assert property (@(posedge clk) !rst_n || &commit_ok);
  f_read :
  assert property (@(posedge clk) !rst_n || &read_ok);
  f_out :
  assert property (@(posedge clk) !rst_n || out_ok);
  f_seq :
  assert property (@(posedge clk) !rst_n || u_dut.state_q == 2'd0 || u_dut.hdr_q.ver.slot == cur_seq_q);
  f_row_count :
  assert property (@(posedge clk) !rst_n || u_dut.state_q != 2'd1 || u_dut.wr_row_q == row_count_q);

  // every prefetch row carries the rows of the version it reports
  f_data :
  assert property (@(posedge clk) !rst_n || !pf_row_valid || !pf_row.ver.valid ||
    pf_row.data[TAG_W-1:0] == {pf_row.ver.slot[SEQ_W-1:0], 2'(pf_row.row)});
`endif

`ifndef FV_COVER
  // induction strengthening, the checker and the store saw the same commits and publications
  ver_t published;
  logic reader_first;
  logic reader_past;
  logic [SLOT_W-1:0] pos_diff;

  assign published = u_dut.ver_q[watch_group];
  assign pos_diff = u_dut.u_hazard.pos_slot_q - watch_slot;
  assign reader_first = u_dut.u_hazard.pos_valid_q &&
      u_dut.u_hazard.pos_slot_q == watch_slot &&
      u_dut.u_hazard.pos_symbol_q == watch_symbol && u_dut.u_hazard.first_valid_q &&
      u_dut.u_hazard.first_group_q >= watch_group;
  assign reader_past = u_dut.u_hazard.pos_valid_q && ((pos_diff != '0 && !pos_diff[SLOT_W-1]) ||
      (pos_diff == '0 && u_dut.u_hazard.pos_symbol_q > watch_symbol));

  f_same_hdr :
  assert property (@(posedge clk) !rst_n || u_check.hdr_q == u_dut.hdr_q);
  f_same_ver :
  assert property (@(posedge clk) !rst_n || (pub_valid && pub.group == watch_group) ||
    u_check.published_q == published);
  f_same_ver_pub :
  assert property (@(posedge clk) !rst_n || !(pub_valid && pub.group == watch_group) ||
    (u_check.published_q == u_dut.last_ver_q[watch_group] && pub.ver == published));
  f_seen_first :
  assert property (@(posedge clk) !rst_n || !reader_first || u_check.seen_first_q);
  f_seen_past :
  assert property (@(posedge clk) !rst_n || !reader_past || u_check.seen_past_q);
  f_release_seen :
  assert property (@(posedge clk) !rst_n || u_dut.state_q != 2'd2 ||
    !u_dut.u_hazard.release_q ||
    u_dut.hdr_q.group != watch_group || u_dut.hdr_q.slot != watch_slot ||
    u_dut.hdr_q.symbol != watch_symbol || u_check.allowed);
`endif


endmodule
