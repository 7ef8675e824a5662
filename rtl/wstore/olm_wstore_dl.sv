module olm_wstore_dl
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type hdr_t = commit_hdr_t,
    parameter type acc_t = srs_acc_t,
    parameter type occ_t = dl_occ_t,
    parameter type rsp_t = dl_occ_rsp_t,
    parameter type evt_t = dl_sw_evt_t,
    localparam sizes_t SZ = olm_sizes(CFG)
) (
    input  logic                                   clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic                                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       [SYM_W-1:0] dl_switch,
    input  logic                                   cm_hdr_valid,
    output logic                                   cm_hdr_ready,
    input  hdr_t                                   cm_hdr,
    input  logic                                   cm_row_valid,
    output logic                                   cm_row_ready,
    input  olm_cfg#(CFG)::commit_row_t             cm_row,
    output logic                                   cm_done_valid,
    output commit_status_e                         cm_done_status,
    input  logic                                   acc_valid,
    input  acc_t                                   acc,
    input  logic                                   occ_valid,
    input  occ_t                                   occ,
    output logic                                   occ_rsp_valid,
    output rsp_t                                   occ_rsp,
    output logic                                   pf_row_valid,
    output olm_cfg#(CFG)::pf_row_t                 pf_row,
    output evt_t                                   sw_evt
);

  localparam int unsigned NUM_GROUP = SZ.max_group;
  localparam int unsigned NUM_SLOT = SZ.dl_ws_slots;
  localparam int unsigned NUM_ROW = SZ.ws_rows_per_slot;
  localparam int unsigned DEPTH = SZ.dl_ws_depth;
  localparam int unsigned AW = SZ.dl_ws_aw;
  localparam int unsigned SLOT_IDX_W = SZ.dl_ws_slot_w;
  localparam int unsigned ROW_W = SZ.ws_row_w;
  localparam int unsigned ROW_IDX_W = SZ.ws_row_idx_w;
  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(NUM_ROW - 1);
  localparam int unsigned SLICE_ANT = (SZ.num_ant < 8) ? SZ.num_ant : 8;
  localparam int unsigned SLICES = SZ.num_ant / SLICE_ANT;
  localparam int unsigned NUM_FREE = 3;

  // a current and a pending slot per group, one commit, one held slot and three frees in flight
  if (NUM_GROUP > 2 ** GROUP_W || NUM_SLOT < 2 * NUM_GROUP + 3) begin : g_slot_check
    $error("olm_wstore_dl: dl_ws_slots must be at least twice the group count plus 3");
  end

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ROWS,
    ST_LAND
  } state_e;

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;

  state_e                    state_q;

  // switch decisions
  logic                      cancel;
  logic                      promote;
  logic                      answer_valid;
  logic      [  GROUP_W-1:0] answer_group;
  dl_ver_t                   answer_ver;
  slot_idx_t                 answer_slot;
  logic                      hit;
  logic                      fetch_start;

  // commit
  logic      [  GROUP_W-1:0] hdr_group_q;
  logic      [   SLOT_W-1:0] hdr_slot_q;
  logic      [    SYM_W-1:0] hdr_symbol_q;
  slot_idx_t                 new_slot_q;
  logic      [ROW_IDX_W-1:0] wr_row_q;
  logic                      hdr_fire;
  logic                      row_fire;
  logic                      row_done;
  logic                      land;

  // fetch
  logic                      fetch_q;
  logic                      rd_busy_q;
  logic      [ROW_IDX_W-1:0] rd_row_q;
  slot_idx_t                 rd_slot_q;
  logic      [  GROUP_W-1:0] rd_group_q;
  logic      [   SLOT_W-1:0] rd_ver_slot_q;
  logic                      rd_last;
  logic                      holding;
  logic                      out_valid_q;
  logic      [  GROUP_W-1:0] out_group_q;
  logic      [   SLOT_W-1:0] out_ver_slot_q;
  logic      [ROW_IDX_W-1:0] out_row_q;
  logic                      out_last_q;

  // free list
  logic      [ NUM_FREE-1:0] free_valid;
  slot_idx_t [ NUM_FREE-1:0] free_slot;
  logic      [ NUM_FREE-1:0] free_valid_q;
  slot_idx_t [ NUM_FREE-1:0] free_slot_q;
  logic      [ NUM_FREE-1:0] hold;
  logic      [ NUM_FREE-1:0] free_now;
  logic                      pick_valid;
  slot_idx_t                 pick_slot;
  logic      [ NUM_SLOT-1:0] free_mask;
  logic                      held_valid;
  slot_idx_t                 held_slot;

  // ram port
  logic      [       AW-1:0] pick_addr;
  logic      [       AW-1:0] fetch_addr;
  logic      [    ROW_W-1:0] ram_rdata;

  // outputs
  logic                      rsp_valid_q;
  rsp_t                      rsp_q;
  evt_t                      evt_q;
  logic                      done_valid_q;

  // handshakes
  assign cm_hdr_ready = state_q == ST_IDLE && pick_valid;
  assign hdr_fire = cm_hdr_valid && cm_hdr_ready;
  assign cm_row_ready = state_q == ST_ROWS && !rd_busy_q;
  assign row_fire = cm_row_valid && cm_row_ready;
  assign row_done = row_fire && wr_row_q == LAST_ROW;
  assign land = state_q == ST_LAND;

  olm_wstore_dl_switch #(
      .CFG  (CFG),
      .acc_t(acc_t),
      .occ_t(occ_t)
  ) u_switch (
      .clk          (clk),
      .rst_n        (rst_n),
      .dl_switch    (dl_switch),
      .acc_valid    (acc_valid),
      .acc          (acc),
      .occ_valid    (occ_valid),
      .occ          (occ),
      .land         (land),
      .land_group   (hdr_group_q),
      .land_slot    (hdr_slot_q),
      .land_symbol  (hdr_symbol_q),
      .land_new_slot(new_slot_q),
      .cancel       (cancel),
      .promote      (promote),
      .answer_valid (answer_valid),
      .answer_group (answer_group),
      .answer_ver   (answer_ver),
      .answer_slot  (answer_slot),
      .hit          (hit),
      .fetch_start  (fetch_start),
      .free_valid   (free_valid),
      .free_slot    (free_slot)
  );

  // replaced slots, applied to the free list one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= '0;
      free_slot_q  <= '0;
    end else begin
      free_valid_q <= free_valid;
      free_slot_q  <= free_slot;
    end
  end

  // commit control. This block and the fetch block are kept whole, because the slices of the
  // RAM port hold copies of some of their registers.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      hdr_group_q  <= '0;
      hdr_slot_q   <= '0;
      hdr_symbol_q <= '0;
      new_slot_q   <= '0;
      wr_row_q     <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (hdr_fire) begin
            state_q      <= ST_ROWS;
            hdr_group_q  <= cm_hdr.group;
            hdr_slot_q   <= cm_hdr.slot;
            hdr_symbol_q <= cm_hdr.symbol;
            new_slot_q   <= pick_slot;
            wr_row_q     <= '0;
          end
        end
        ST_ROWS: begin
          if (row_fire) begin
            wr_row_q <= wr_row_q + 1'b1;
          end
          if (row_done) begin
            state_q <= ST_LAND;
          end
        end
        ST_LAND: state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // fetch, the slot is latched with the answer and its address formed in the next cycle
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q       <= 1'b0;
      rd_busy_q     <= 1'b0;
      rd_row_q      <= '0;
      rd_slot_q     <= '0;
      rd_group_q    <= '0;
      rd_ver_slot_q <= '0;
    end else begin
      fetch_q <= fetch_start && !holding;
      if (fetch_start && !holding) begin
        rd_slot_q     <= answer_slot;
        rd_group_q    <= answer_group;
        rd_ver_slot_q <= answer_ver.slot;
      end
      if (fetch_q) begin
        rd_busy_q <= 1'b1;
        rd_row_q  <= '0;
      end else if (rd_last) begin
        rd_busy_q <= 1'b0;
      end else if (rd_busy_q) begin
        rd_row_q <= rd_row_q + 1'b1;
      end
    end
  end

  assign rd_last = rd_busy_q && rd_row_q == LAST_ROW;
  assign holding = fetch_q || rd_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      out_group_q    <= '0;
      out_ver_slot_q <= '0;
      out_row_q      <= '0;
      out_last_q     <= 1'b0;
    end else begin
      out_valid_q    <= rd_busy_q;
      out_group_q    <= rd_group_q;
      out_ver_slot_q <= rd_ver_slot_q;
      out_row_q      <= rd_row_q;
      out_last_q     <= rd_last;
    end
  end

  assign pf_row_valid = out_valid_q;
  always_comb begin
    pf_row           = '0;
    pf_row.group     = out_group_q;
    pf_row.ver.valid = 1'b1;
    pf_row.ver.slot  = out_ver_slot_q;
    pf_row.row       = out_row_q;
    pf_row.last      = out_last_q;
    pf_row.data      = ram_rdata;
  end

  // one port, a fetch read wins because cm_row_ready is low while it runs
  assign pick_addr  = AW'(pick_slot) * AW'(NUM_ROW);
  assign fetch_addr = AW'(rd_slot_q) * AW'(NUM_ROW);

  olm_wstore_port #(
      .CFG  (CFG),
      .DEPTH(DEPTH)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_start     (fetch_q),
      .rd_start_read(1'b1),
      .rd_start_addr(fetch_addr),
      .rd_last      (rd_last),
      .wr_start     (hdr_fire),
      .wr_start_addr(pick_addr),
      .wr_valid     (cm_row_valid),
      .wr_fire      (row_fire),
      .wr_done      (row_done),
      .wdata        (cm_row.data),
      .rdata        (ram_rdata)
  );

  // a slot that the running fetch still reads is held until its last read
  for (genvar i = 0; i < NUM_FREE; i++) begin : g_hold
    assign hold[i] = free_valid_q[i] && holding && !rd_last && free_slot_q[i] == rd_slot_q;
    assign free_now[i] = free_valid_q[i] && !hold[i];
  end

  olm_wstore_free #(
      .NUM_SLOT(NUM_SLOT),
      .NUM_FREE(NUM_FREE)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_valid   (pick_valid),
      .pick_slot    (pick_slot),
      .take_valid   (hdr_fire),
      .free_valid   (free_now),
      .free_slot    (free_slot_q),
      .hold_valid   (|hold),
      .hold_slot    (rd_slot_q),
      .release_valid(rd_last),
      .free_mask    (free_mask),
      .held_valid   (held_valid),
      .held_slot    (held_slot)
  );

  // answers and event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
      evt_q        <= '0;
      done_valid_q <= 1'b0;
    end else begin
      rsp_valid_q   <= answer_valid;
      rsp_q.hit     <= hit;
      rsp_q.ver     <= answer_ver.valid ? answer_ver : '0;
      evt_q.promote <= promote;
      evt_q.cancel  <= cancel;
      done_valid_q  <= land;
    end
  end

  assign occ_rsp_valid = rsp_valid_q;
  assign occ_rsp = rsp_q;
  assign sw_evt = evt_q;
  assign cm_done_valid = done_valid_q;
  assign cm_done_status = CM_PUBLISHED;

`ifndef SYNTHESIS
  // slot references
  logic [NUM_SLOT-1:0] cur_mask;
  logic [NUM_SLOT-1:0] pend_mask;
  logic [NUM_SLOT-1:0] flight_mask;
  logic [NUM_SLOT-1:0] commit_mask;
  logic [NUM_SLOT-1:0] held_mask;
  logic                shared;

  always_comb begin
    cur_mask    = '0;
    pend_mask   = '0;
    flight_mask = '0;
    commit_mask = '0;
    held_mask   = '0;
    shared      = 1'b0;
    for (int g = 0; g < NUM_GROUP; g++) begin
      if (u_switch.table_q[g].cur_load) begin
        shared = shared || cur_mask[u_switch.table_q[g].cur_slot] ||
            pend_mask[u_switch.table_q[g].cur_slot];
        cur_mask[u_switch.table_q[g].cur_slot] = 1'b1;
      end
      if (u_switch.table_q[g].pend_load) begin
        shared = shared || cur_mask[u_switch.table_q[g].pend_slot] ||
            pend_mask[u_switch.table_q[g].pend_slot];
        pend_mask[u_switch.table_q[g].pend_slot] = 1'b1;
      end
    end
    for (int i = 0; i < NUM_FREE; i++) begin
      if (free_valid_q[i]) begin
        flight_mask[free_slot_q[i]] = 1'b1;
      end
    end
    if (state_q != ST_IDLE) begin
      commit_mask[new_slot_q] = 1'b1;
    end
    if (held_valid) begin
      held_mask[held_slot] = 1'b1;
    end
  end

  // Every slot is free or in exactly one use. A landing commit adds one slot to the current,
  // pending and in-flight ones, and each acc, promotion or commit of a cycle moves as many from
  // the tables to the frees in flight as it takes, so that count exceeds two per group only in
  // the cycle after a landing.
  logic [$clog2(NUM_SLOT+1)-1:0] used_count;

  always_comb begin
    used_count = '0;
    for (int s = 0; s < NUM_SLOT; s++) begin
      used_count = used_count + ($bits(used_count))'(cur_mask[s] || pend_mask[s] || flight_mask[s]);
    end
  end

  // last cycle's state
  logic                 live_q;
  logic                 last_occ_q;
  logic                 last_occ_qq;
  logic                 last_out_valid_q;
  logic                 last_out_last_q;
  logic [ROW_IDX_W-1:0] last_out_row_q;
  logic [  GROUP_W-1:0] last_out_group_q;
  logic [   SLOT_W-1:0] last_out_ver_q;
  logic                 fetch_seen_q;
  logic [          4:0] fetch_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q           <= 1'b0;
      last_occ_q       <= 1'b0;
      last_occ_qq      <= 1'b0;
      last_out_valid_q <= 1'b0;
      last_out_last_q  <= 1'b0;
      last_out_row_q   <= '0;
      last_out_group_q <= '0;
      last_out_ver_q   <= '0;
      fetch_seen_q     <= 1'b0;
      fetch_gap_q      <= '0;
    end else begin
      live_q           <= 1'b1;
      last_occ_q       <= occ_valid;
      last_occ_qq      <= last_occ_q;
      last_out_valid_q <= pf_row_valid;
      last_out_last_q  <= pf_row.last;
      last_out_row_q   <= pf_row.row;
      last_out_group_q <= pf_row.group;
      last_out_ver_q   <= pf_row.ver.slot;
      if (occ_valid && occ.fetch) begin
        fetch_seen_q <= 1'b1;
        fetch_gap_q  <= 5'd1;
      end else if (fetch_gap_q != '1) begin
        fetch_gap_q <= fetch_gap_q + 1'b1;
      end
    end
  end

  // invariants
  logic              own_ok;
  logic              account_ok;
  logic              count_ok;
  logic              fetch_cur_ok;
  logic              fetch_pend_ok;
  logic              hold_free_ok;
  logic              fetch_single_ok;
  logic              free_distinct_ok;
  logic              held_ok;
  logic              slot_ready_ok;
  logic              write_ok;
  logic              addr_ok;
  logic              range_ok;
  logic              rsp_ok;
  logic              row_next_ok;
  logic              row_first_ok;
  logic [SLICES-1:0] copy_ok;
  logic [    AW-1:0] wr_addr_ref;
  logic [    AW-1:0] rd_addr_ref;

  // every slice addresses the row of its commit or fetch
  assign wr_addr_ref = AW'(new_slot_q) * AW'(NUM_ROW) + AW'(wr_row_q);
  assign rd_addr_ref = AW'(rd_slot_q) * AW'(NUM_ROW) + AW'(rd_row_q);

  for (genvar s = 0; s < SLICES; s++) begin : g_copy
    assign copy_ok[s] = u_port.g_slice[s].busy == rd_busy_q &&
        u_port.g_slice[s].rows == (state_q == ST_ROWS) &&
        (!rd_busy_q || u_port.g_slice[s].rd_addr == rd_addr_ref) &&
        (state_q != ST_ROWS || u_port.g_slice[s].wr_addr == wr_addr_ref);
  end

  // a current or pending slot, the commit's slot, a slot in flight to the free list and the
  // held slot are each referenced once and never free
  assign own_ok = !shared && ((cur_mask | pend_mask | commit_mask | flight_mask | held_mask) &
      free_mask) == '0 && (commit_mask & (cur_mask | pend_mask | flight_mask | held_mask)) == '0 &&
      (flight_mask & (cur_mask | pend_mask | held_mask)) == '0 &&
      (held_mask & (cur_mask | pend_mask)) == '0;

  assign account_ok = (cur_mask | pend_mask | commit_mask | flight_mask | held_mask | free_mask) ==
      '1;
  assign count_ok = 32'(used_count) <= 2 * NUM_GROUP + 32'(done_valid_q);

  // every fetch reads the slot of its group's current version, never a pending one
  assign fetch_cur_ok = !holding || (u_switch.table_q[rd_group_q].cur_load &&
      u_switch.table_q[rd_group_q].cur_slot == rd_slot_q) ||
      (held_valid && held_slot == rd_slot_q) || flight_mask[rd_slot_q];
  assign fetch_pend_ok = !holding || !pend_mask[rd_slot_q];

  // no slot is freed while a fetch holds it
  assign hold_free_ok = !holding || !free_mask[rd_slot_q];

  assign fetch_single_ok = !fetch_start || !holding;

  // the frees of one decision never share a slot, and only the running fetch holds one
  always_comb begin
    free_distinct_ok = 1'b1;
    for (int i = 0; i < NUM_FREE; i++) begin
      for (int j = i + 1; j < NUM_FREE; j++) begin
        if (free_valid_q[i] && free_valid_q[j] && free_slot_q[i] == free_slot_q[j]) begin
          free_distinct_ok = 1'b0;
        end
      end
    end
  end

  assign held_ok = !(|hold && held_valid) && (!held_valid || (holding && rd_slot_q == held_slot));

  assign slot_ready_ok = !live_q || state_q != ST_IDLE || pick_valid;
  assign write_ok = !row_fire || (!free_mask[new_slot_q] && !cur_mask[new_slot_q] &&
      !pend_mask[new_slot_q] && !rd_busy_q);
  assign addr_ok = rd_row_q <= LAST_ROW && (state_q != ST_ROWS || wr_row_q <= LAST_ROW);
  assign range_ok = (state_q == ST_IDLE || 32'(hdr_group_q) < NUM_GROUP) &&
      32'(new_slot_q) < NUM_SLOT && 32'(rd_slot_q) < NUM_SLOT;
  assign rsp_ok = (occ_rsp_valid == last_occ_qq && (!occ_rsp_valid ||
      occ_rsp.ver.valid || (occ_rsp.ver == '0 && !occ_rsp.hit)));
  assign row_next_ok = !live_q || !last_out_valid_q || last_out_last_q || (pf_row_valid &&
      pf_row.row == last_out_row_q + 1'b1 && pf_row.group == last_out_group_q &&
      pf_row.ver.slot == last_out_ver_q);
  assign row_first_ok = !live_q || !pf_row_valid || (last_out_valid_q && !last_out_last_q) ||
      pf_row.row == '0;

`ifdef FORMAL
  // one-expression forms for the Yosys proof
  f_own :
  assert property (@(posedge clk) !rst_n || own_ok);
  f_account :
  assert property (@(posedge clk) !rst_n || account_ok);
  f_count :
  assert property (@(posedge clk) !rst_n || count_ok);
  f_fetch_cur :
  assert property (@(posedge clk) !rst_n || fetch_cur_ok);
  f_fetch_pend :
  assert property (@(posedge clk) !rst_n || fetch_pend_ok);
  f_hold_free :
  assert property (@(posedge clk) !rst_n || hold_free_ok);
  f_free_distinct :
  assert property (@(posedge clk) !rst_n || free_distinct_ok);
  f_held :
  assert property (@(posedge clk) !rst_n || held_ok);
  f_slot_ready :
  assert property (@(posedge clk) !rst_n || slot_ready_ok);
  f_write :
  assert property (@(posedge clk) !rst_n || write_ok);
  f_addr :
  assert property (@(posedge clk) !rst_n || addr_ok);
  f_range :
  assert property (@(posedge clk) !rst_n || range_ok);
  f_rsp :
  assert property (@(posedge clk) !rst_n || rsp_ok);
  f_row_next :
  assert property (@(posedge clk) !rst_n || row_next_ok);
  f_row_first :
  assert property (@(posedge clk) !rst_n || row_first_ok);
  f_copy :
  assert property (@(posedge clk) !rst_n || &copy_ok);
`else
  // senders
  a_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_hdr_valid && !cm_hdr_ready |=> cm_hdr_valid && $stable(
      cm_hdr
  ));
  a_row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_row_valid && !cm_row_ready |=> cm_row_valid && $stable(
      cm_row
  ));
  a_hdr_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_fire |-> cm_hdr.dir == DIR_DL && 32'(cm_hdr.group) < NUM_GROUP);
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_fire |-> cm_row.row == wr_row_q && cm_row.last == (wr_row_q == LAST_ROW));
  a_occ_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    occ_valid && occ.fetch && fetch_seen_q |-> 32'(fetch_gap_q) >= DL_OCC_SPACING);

  // switch state
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) occ_valid |-> ##DL_OCC_RSP_LAT occ_rsp_valid);
  a_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ok);
  a_evt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sw_evt.promote |-> $past(
      occ_valid, DL_OCC_RSP_LAT
  ));

  // slot ownership
  a_own :
  assert property (@(posedge clk) disable iff (!rst_n) own_ok);
  a_account :
  assert property (@(posedge clk) disable iff (!rst_n) account_ok);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok);
  a_fetch_cur :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_cur_ok);
  a_fetch_pend :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pend_ok);
  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n) hold_free_ok);
  a_fetch_single :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_single_ok);
  a_free_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) free_distinct_ok);
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok);
  a_slot_ready :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ready_ok);
  a_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok);
  a_addr :
  assert property (@(posedge clk) disable iff (!rst_n) addr_ok);
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n) range_ok);
  a_copy :
  assert property (@(posedge clk) disable iff (!rst_n) &copy_ok);

  // fetch rows
  a_row_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    occ_valid ##DL_OCC_RSP_LAT occ_rsp_valid && occ_rsp.hit && $past(
      occ.fetch, DL_OCC_RSP_LAT
  ) |-> ##(DL_FETCH_LAT-DL_OCC_RSP_LAT) pf_row_valid && pf_row.row == '0);
  a_row_next :
  assert property (@(posedge clk) disable iff (!rst_n) row_next_ok);
  a_row_first :
  assert property (@(posedge clk) disable iff (!rst_n) row_first_ok);
  a_row_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_row_valid |-> pf_row.last == (pf_row.row == LAST_ROW));
`endif
`endif

endmodule
