module olm_wstore
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter dir_e DIR = DIR_UL,
    parameter type hdr_t = commit_hdr_t,
    parameter type req_t = pf_req_t,
    parameter type pub_msg_t = pub_t,
    parameter type tag_t = ul_tag_t,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned HOLD_W = 24
) (
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       [ HOLD_W-1:0] hold_timeout,
    input  logic                                     cm_hdr_valid,
    output logic                                     cm_hdr_ready,
    input  hdr_t                                     cm_hdr,
    input  logic                                     cm_row_valid,
    output logic                                     cm_row_ready,
    input  olm_cfg#(CFG)::commit_row_t               cm_row,
    output logic                                     cm_done_valid,
    output commit_status_e                           cm_done_status,
    input  logic                                     pf_req_valid,
    output logic                                     pf_req_ready,
    input  req_t                                     pf_req,
    output logic                                     pf_row_valid,
    output olm_cfg#(CFG)::pf_row_t                   pf_row,
    output logic                                     pub_valid,
    output pub_msg_t                                 pub,
    input  logic                                     rd_valid,
    input  tag_t                                     rd_tag,
    output logic                                     timeout_valid,
    output logic                       [GROUP_W-1:0] timeout_group
);

  localparam int unsigned NUM_GROUP = SZ.max_group;
  localparam int unsigned NUM_SLOT = SZ.ws_slots;
  localparam int unsigned NUM_ROW = SZ.ul_ws_rows_per_slot;
  localparam int unsigned DEPTH = SZ.ws_depth;
  localparam int unsigned AW = SZ.ws_aw;
  localparam int unsigned SLOT_IDX_W = SZ.ws_slot_w;
  localparam int unsigned ROW_W = SZ.ws_row_w;
  localparam int unsigned ROW_IDX_W = SZ.ws_row_idx_w;
  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(NUM_ROW - 1);
  localparam int unsigned SLICE_ANT = (SZ.num_ant < 8) ? SZ.num_ant : 8;
  localparam int unsigned SLICES = SZ.num_ant / SLICE_ANT;
  localparam int unsigned NUM_FREE = 2;

  if (SZ.max_group > 2 ** GROUP_W || SZ.ws_slots <= SZ.max_group) begin : g_slot_check
    $error(
        "olm_wstore: ws_slots must exceed the group count, and the group count must fit GROUP_W"
    );
  end

  if (DIR != DIR_UL) begin : g_dir_check
    $error("olm_wstore: the downlink bank is olm_wstore_dl");
  end

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ROWS,
    ST_HOLD
  } state_e;

  state_e                                          state_q;
  logic                                            run_q;

  // group tables
  logic           [ NUM_GROUP-1:0][SLOT_IDX_W-1:0] ptr_q;
  ver_t           [ NUM_GROUP-1:0]                 ver_q;

  // commit
  hdr_t                                            hdr_q;
  logic           [SLOT_IDX_W-1:0]                 new_slot_q;
  logic           [ ROW_IDX_W-1:0]                 wr_row_q;
  logic           [    HOLD_W-1:0]                 hold_count_q;
  logic                                            hdr_fire;
  logic                                            row_fire;
  logic                                            row_done;
  ver_t                                            cur_ver;
  logic           [SLOT_IDX_W-1:0]                 cur_slot;
  ver_t                                            new_ver;
  logic                                            release_hold;
  logic                                            publish;
  logic                                            expire;

  // prefetch
  logic                                            rd_busy_q;
  logic           [ ROW_IDX_W-1:0]                 rd_row_q;
  logic           [SLOT_IDX_W-1:0]                 rd_slot_q;
  logic           [   GROUP_W-1:0]                 rd_group_q;
  ver_t                                            rd_ver_q;
  logic                                            rd_last;
  logic                                            rd_read;
  logic                                            pf_fire;
  logic                                            out_valid_q;
  logic           [   GROUP_W-1:0]                 out_group_q;
  ver_t                                            out_ver_q;
  logic           [ ROW_IDX_W-1:0]                 out_row_q;
  logic                                            out_last_q;

  // free list
  logic                                            pick_valid;
  logic           [SLOT_IDX_W-1:0]                 pick_slot;
  logic                                            unmap_valid;
  logic                                            unmap_held;
  logic           [  NUM_FREE-1:0]                 free_valid;
  logic           [  NUM_FREE-1:0][SLOT_IDX_W-1:0] free_slot;
  logic           [  NUM_SLOT-1:0]                 free_mask;
  logic                                            held_valid;
  logic           [SLOT_IDX_W-1:0]                 held_slot;

  // ram port
  logic           [        AW-1:0]                 pick_addr;
  logic           [        AW-1:0]                 pf_addr;
  logic           [     ROW_W-1:0]                 ram_rdata;

  // outputs
  logic                                            pub_valid_q;
  pub_msg_t                                        pub_q;
  logic                                            done_valid_q;
  commit_status_e                                  done_status_q;
  logic                                            timeout_valid_q;
  logic           [   GROUP_W-1:0]                 timeout_group_q;

  // no handshake in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // handshakes
  assign cm_hdr_ready = run_q && state_q == ST_IDLE && pick_valid;
  assign hdr_fire = cm_hdr_valid && cm_hdr_ready;
  assign cm_row_ready = state_q == ST_ROWS && !rd_busy_q;
  assign row_fire = cm_row_valid && cm_row_ready;
  assign row_done = row_fire && wr_row_q == LAST_ROW;
  assign rd_last = rd_busy_q && rd_row_q == LAST_ROW;
  assign pf_req_ready = run_q && (!rd_busy_q || rd_last);
  assign pf_fire = pf_req_valid && pf_req_ready;

  // publication
  assign cur_ver = ver_q[hdr_q.group];
  assign cur_slot = ptr_q[hdr_q.group];

  logic hold_rule;

  olm_wstore_hazard #(
      .tag_t(tag_t)
  ) u_hazard (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_valid    (rd_valid),
      .rd_tag      (rd_tag),
      .group       (hdr_q.group),
      .slot        (hdr_q.slot),
      .symbol      (hdr_q.symbol),
      .prev_ver    (hdr_q.prev_ver),
      .cur_ver     (cur_ver),
      .hold_rule   (hold_rule),
      .release_hold(release_hold)
  );

  assign new_ver = hdr_q.ver;
  assign expire = state_q == ST_HOLD && !release_hold && hold_timeout != '0 &&
      hold_count_q >= hold_timeout;

  assign publish = state_q == ST_HOLD && release_hold;

  // commit control. This block and the prefetch block are kept whole, because the slices of the
  // RAM port hold copies of some of their registers, and merged copies would drive every slice.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      hdr_q        <= '0;
      new_slot_q   <= '0;
      wr_row_q     <= '0;
      hold_count_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (hdr_fire) begin
            state_q    <= ST_ROWS;
            hdr_q      <= cm_hdr;
            new_slot_q <= pick_slot;
            wr_row_q   <= '0;
          end
        end
        ST_ROWS: begin
          if (row_fire) begin
            wr_row_q <= wr_row_q + 1'b1;
          end
          if (row_done) begin
            state_q      <= ST_HOLD;
            hold_count_q <= HOLD_W'(1);
          end
        end
        ST_HOLD: begin
          if (publish || expire) begin
            state_q <= ST_IDLE;
          end else if (hold_count_q != '1) begin
            hold_count_q <= hold_count_q + 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // group tables, pointer and version change in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
      ver_q <= '0;
    end else if (publish) begin
      ptr_q[hdr_q.group] <= new_slot_q;
      ver_q[hdr_q.group] <= new_ver;
    end
  end

  // prefetch reads, the pointer and version are latched at the request
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q  <= 1'b0;
      rd_row_q   <= '0;
      rd_slot_q  <= '0;
      rd_group_q <= '0;
      rd_ver_q   <= '0;
    end else if (pf_fire) begin
      rd_busy_q  <= 1'b1;
      rd_row_q   <= '0;
      rd_slot_q  <= ptr_q[pf_req.group];
      rd_group_q <= pf_req.group;
      rd_ver_q   <= ver_q[pf_req.group];
    end else if (rd_last) begin
      rd_busy_q <= 1'b0;
    end else if (rd_busy_q) begin
      rd_row_q <= rd_row_q + 1'b1;
    end
  end

  assign rd_read = rd_busy_q && rd_ver_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_group_q <= '0;
      out_ver_q   <= '0;
      out_row_q   <= '0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= rd_busy_q;
      out_group_q <= rd_group_q;
      out_ver_q   <= rd_ver_q;
      out_row_q   <= rd_row_q;
      out_last_q  <= rd_last;
    end
  end

  assign pf_row_valid = out_valid_q;
  always_comb begin
    pf_row       = '0;
    pf_row.group = out_group_q;
    pf_row.ver   = out_ver_q;
    pf_row.row   = out_row_q;
    pf_row.last  = out_last_q;
    pf_row.data  = ram_rdata;
  end

  // one port, a prefetch read wins because cm_row_ready is low while it runs
  assign pick_addr = AW'(pick_slot) * AW'(NUM_ROW);
  assign pf_addr   = AW'(ptr_q[pf_req.group]) * AW'(NUM_ROW);

  olm_wstore_port #(
      .CFG      (CFG),
      .DEPTH    (DEPTH),
      .READ_FLAG(1'b1)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_start     (pf_fire),
      .rd_start_read(ver_q[pf_req.group].valid),
      .rd_start_addr(pf_addr),
      .rd_last      (rd_last),
      .wr_start     (hdr_fire),
      .wr_start_addr(pick_addr),
      .wr_valid     (cm_row_valid),
      .wr_fire      (row_fire),
      .wr_done      (row_done),
      .wdata        (cm_row.data),
      .rdata        (ram_rdata)
  );

  // free list, an old slot that a prefetch still reads is released when that prefetch ends
  assign unmap_valid = publish && cur_ver.valid;
  assign unmap_held = (rd_read && !rd_last && rd_slot_q == cur_slot) ||
      (pf_fire && pf_req.group == hdr_q.group);

  assign free_valid = {expire, unmap_valid && !unmap_held};
  assign free_slot = {new_slot_q, cur_slot};

  olm_wstore_free #(
      .NUM_SLOT(NUM_SLOT),
      .NUM_FREE(NUM_FREE)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_valid   (pick_valid),
      .pick_slot    (pick_slot),
      .take_valid   (hdr_fire),
      .free_valid   (free_valid),
      .free_slot    (free_slot),
      .hold_valid   (unmap_valid && unmap_held),
      .hold_slot    (cur_slot),
      .release_valid(rd_read && rd_last && rd_slot_q == held_slot),
      .free_mask    (free_mask),
      .held_valid   (held_valid),
      .held_slot    (held_slot)
  );

  // result pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_valid_q     <= 1'b0;
      pub_q           <= '0;
      done_valid_q    <= 1'b0;
      done_status_q   <= CM_PUBLISHED;
      timeout_valid_q <= 1'b0;
      timeout_group_q <= '0;
    end else begin
      pub_valid_q     <= publish;
      pub_q.group     <= hdr_q.group;
      pub_q.ver       <= new_ver;
      done_valid_q    <= publish || expire;
      done_status_q   <= expire ? CM_TIMEOUT : CM_PUBLISHED;
      timeout_valid_q <= expire;
      timeout_group_q <= hdr_q.group;
    end
  end

  assign pub_valid = pub_valid_q;
  assign pub = pub_q;
  assign cm_done_valid = done_valid_q;
  assign cm_done_status = done_status_q;
  assign timeout_valid = timeout_valid_q;
  assign timeout_group = timeout_group_q;

`ifndef SYNTHESIS
  // slot ownership
  logic [NUM_SLOT-1:0] mapped_mask;
  logic [NUM_SLOT-1:0] commit_mask;
  logic [NUM_SLOT-1:0] read_mask;
  logic                mapped_twice;

  always_comb begin
    mapped_mask  = '0;
    mapped_twice = 1'b0;
    for (int g = 0; g < NUM_GROUP; g++) begin
      if (ver_q[g].valid) begin
        mapped_twice = mapped_twice || mapped_mask[ptr_q[g]];
        mapped_mask[ptr_q[g]] = 1'b1;
      end
    end
    commit_mask = '0;
    if (state_q != ST_IDLE) begin
      commit_mask[new_slot_q] = 1'b1;
    end
    read_mask = '0;
    if (rd_read) begin
      read_mask[rd_slot_q] = 1'b1;
    end
  end

  // last cycle's state
  logic                                  last_live_q;
  logic                                  last_publish_q;
  logic                                  last_rule_q;
  logic [   GROUP_W-1:0]                 last_group_q;
  logic [SLOT_IDX_W-1:0]                 last_new_slot_q;
  ver_t                                  last_new_ver_q;
  logic [ NUM_GROUP-1:0][SLOT_IDX_W-1:0] last_ptr_q;
  ver_t [ NUM_GROUP-1:0]                 last_ver_q;
  logic                                  last_out_valid_q;
  logic [   GROUP_W-1:0]                 last_out_group_q;
  ver_t                                  last_out_ver_q;
  logic [ ROW_IDX_W-1:0]                 last_out_row_q;
  logic                                  last_out_last_q;
  logic                                  last_fire_q;
  logic                                  last_fire_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_live_q      <= 1'b0;
      last_publish_q   <= 1'b0;
      last_rule_q      <= 1'b0;
      last_out_valid_q <= 1'b0;
      last_fire_q      <= 1'b0;
      last_fire_qq     <= 1'b0;
    end else begin
      last_live_q      <= 1'b1;
      last_publish_q   <= publish;
      last_rule_q      <= hold_rule;
      last_out_valid_q <= pf_row_valid;
      last_fire_q      <= pf_fire;
      last_fire_qq     <= last_fire_q;
    end
  end

  always_ff @(posedge clk) begin
    last_group_q     <= hdr_q.group;
    last_new_slot_q  <= new_slot_q;
    last_new_ver_q   <= new_ver;
    last_ptr_q       <= ptr_q;
    last_ver_q       <= ver_q;
    last_out_group_q <= pf_row.group;
    last_out_ver_q   <= pf_row.ver;
    last_out_row_q   <= pf_row.row;
    last_out_last_q  <= pf_row.last;
  end

  // invariants
  logic [NUM_GROUP-1:0] table_ok;
  logic                 own_ok;
  logic                 rd_owner_ok;
  logic                 held_ok;
  logic                 addr_ok;
  logic                 range_ok;
  logic                 read_ok;
  logic                 write_ok;
  logic                 hold_ok;
  logic                 expire_ok;
  logic                 row_next_ok;
  logic                 row_first_ok;
  logic                 row_start_ok;
  logic [   SLICES-1:0] copy_ok;
  logic [       AW-1:0] wr_addr_ref;
  logic [       AW-1:0] rd_addr_ref;

  // every slice addresses the row of its commit or prefetch
  assign wr_addr_ref = AW'(new_slot_q) * AW'(NUM_ROW) + AW'(wr_row_q);
  assign rd_addr_ref = AW'(rd_slot_q) * AW'(NUM_ROW) + AW'(rd_row_q);

  for (genvar s = 0; s < SLICES; s++) begin : g_copy
    assign copy_ok[s] = u_port.g_slice[s].busy == rd_busy_q &&
        u_port.g_slice[s].read == rd_read && u_port.g_slice[s].rows == (state_q == ST_ROWS) &&
        (!rd_busy_q || u_port.g_slice[s].rd_addr == rd_addr_ref) &&
        (state_q != ST_ROWS || u_port.g_slice[s].wr_addr == wr_addr_ref);
  end

  for (genvar g = 0; g < NUM_GROUP; g++) begin : g_table
    assign table_ok[g] = !last_live_q || ((last_publish_q && last_group_q == GROUP_W'(g)) ?
        (ptr_q[g] == last_new_slot_q && ver_q[g] == last_new_ver_q) :
        (ptr_q[g] == last_ptr_q[g] && ver_q[g] == last_ver_q[g]));
  end

  assign own_ok = !mapped_twice && ((mapped_mask | commit_mask | read_mask) & free_mask) == '0 &&
      (commit_mask & (mapped_mask | read_mask)) == '0;
  assign rd_owner_ok = !rd_read || (rd_ver_q.valid && ver_q[rd_group_q] == rd_ver_q &&
      ptr_q[rd_group_q] == rd_slot_q) || (held_valid && held_slot == rd_slot_q);
  assign held_ok = !held_valid || (!mapped_mask[held_slot] && rd_read &&
      rd_slot_q == held_slot && !free_mask[held_slot]);
  assign addr_ok = rd_row_q <= LAST_ROW && (state_q != ST_ROWS || wr_row_q <= LAST_ROW);
  assign range_ok = (state_q == ST_IDLE || 32'(hdr_q.group) < NUM_GROUP) &&
      (!rd_busy_q || 32'(rd_group_q) < NUM_GROUP) && 32'(new_slot_q) < NUM_SLOT &&
      32'(rd_slot_q) < NUM_SLOT;
  assign read_ok = !rd_read || !free_mask[rd_slot_q];
  assign write_ok = !row_fire || (!free_mask[new_slot_q] && !mapped_mask[new_slot_q] && !rd_read);
  assign hold_ok = !last_live_q || !publish || last_rule_q;
  assign expire_ok = !expire || (hold_timeout != '0 && hold_count_q >= hold_timeout);
  assign row_next_ok = !last_live_q || !last_out_valid_q || last_out_last_q || (pf_row_valid &&
      pf_row.row == last_out_row_q + 1'b1 && pf_row.group == last_out_group_q &&
      pf_row.ver == last_out_ver_q);
  assign row_first_ok = !last_live_q || !pf_row_valid || (last_out_valid_q && !last_out_last_q) ||
      pf_row.row == '0;
  assign row_start_ok = !last_live_q || !last_fire_qq || (pf_row_valid && pf_row.row == '0);

`ifdef FORMAL
  // one-expression forms for the Yosys proof
  f_table :
  assert property (@(posedge clk) !rst_n || &table_ok);
  f_own :
  assert property (@(posedge clk) !rst_n || own_ok);
  f_rd_owner :
  assert property (@(posedge clk) !rst_n || rd_owner_ok);
  f_held :
  assert property (@(posedge clk) !rst_n || held_ok);
  f_addr :
  assert property (@(posedge clk) !rst_n || addr_ok);
  f_range :
  assert property (@(posedge clk) !rst_n || range_ok);
  f_read_not_free :
  assert property (@(posedge clk) !rst_n || read_ok);
  f_write_not_used :
  assert property (@(posedge clk) !rst_n || write_ok);
  f_hold_rule :
  assert property (@(posedge clk) !rst_n || hold_ok);
  f_expire_rule :
  assert property (@(posedge clk) !rst_n || expire_ok);
  f_row_next :
  assert property (@(posedge clk) !rst_n || row_next_ok);
  f_row_first :
  assert property (@(posedge clk) !rst_n || row_first_ok);
  f_row_start :
  assert property (@(posedge clk) !rst_n || row_start_ok);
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
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_req_valid && !pf_req_ready |=> pf_req_valid && $stable(
      pf_req
  ));
  a_hdr_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_fire |-> cm_hdr.dir == DIR && 32'(cm_hdr.group) < NUM_GROUP);
  a_hdr_kept :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != ST_IDLE |-> hdr_q.dir == DIR);
  a_req_group :
  assert property (@(posedge clk) disable iff (!rst_n) pf_fire |-> 32'(pf_req.group) < NUM_GROUP);
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_fire |-> cm_row.row == wr_row_q && cm_row.last == (wr_row_q == LAST_ROW));

  // publication
  a_table :
  assert property (@(posedge clk) disable iff (!rst_n) &table_ok);
  a_pub_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pub_valid |-> ver_q[pub.group] == pub.ver);
  a_hold_rule :
  assert property (@(posedge clk) disable iff (!rst_n) publish |-> $past(hold_rule));
  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n) hold_ok);
  a_expire_rule :
  assert property (@(posedge clk) disable iff (!rst_n) expire_ok);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cm_done_valid |-> $past(
      state_q == ST_HOLD
  ) && state_q == ST_IDLE);
  a_pub_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    pub_valid |-> cm_done_valid && cm_done_status == CM_PUBLISHED);
  a_timeout_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    timeout_valid |-> cm_done_valid && cm_done_status == CM_TIMEOUT && !pub_valid);
  a_done_kind :
  assert property (@(posedge clk) disable iff (!rst_n) cm_done_valid |-> pub_valid || timeout_valid);

  // slot ownership
  a_own :
  assert property (@(posedge clk) disable iff (!rst_n) own_ok);
  a_rd_owner :
  assert property (@(posedge clk) disable iff (!rst_n) rd_owner_ok);
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok);
  a_addr :
  assert property (@(posedge clk) disable iff (!rst_n) addr_ok);
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n) range_ok);
  a_read_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) read_ok);
  a_write_not_used :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok);
  a_copy :
  assert property (@(posedge clk) disable iff (!rst_n) &copy_ok);

  // prefetch rows
  a_row_start :
  assert property (@(posedge clk) disable iff (!rst_n) row_start_ok);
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
