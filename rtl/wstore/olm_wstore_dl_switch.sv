module olm_wstore_dl_switch
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type acc_t = srs_acc_t,
    parameter type occ_t = dl_occ_t,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned SLOT_IDX_W = SZ.dl_ws_slot_w,
    localparam int unsigned NUM_FREE = 3
) (
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic    [     SYM_W-1:0]                 dl_switch,
    input  logic                                     acc_valid,
    input  acc_t                                     acc,
    input  logic                                     occ_valid,
    input  occ_t                                     occ,
    input  logic                                     land,
    input  logic    [   GROUP_W-1:0]                 land_group,
    input  logic    [    SLOT_W-1:0]                 land_slot,
    input  logic    [     SYM_W-1:0]                 land_symbol,
    input  logic    [SLOT_IDX_W-1:0]                 land_new_slot,
    output logic                                     cancel,
    output logic                                     promote,
    output logic                                     answer_valid,
    output logic    [   GROUP_W-1:0]                 answer_group,
    output dl_ver_t                                  answer_ver,
    output logic    [SLOT_IDX_W-1:0]                 answer_slot,
    output logic                                     hit,
    output logic                                     fetch_start,
    output logic    [  NUM_FREE-1:0]                 free_valid,
    output logic    [  NUM_FREE-1:0][SLOT_IDX_W-1:0] free_slot
);

  localparam int unsigned NUM_GROUP = SZ.max_group;
  localparam int unsigned NUM_SLOT = SZ.dl_ws_slots;

  localparam int unsigned REL_W = SYM_TIME_W + 1;
  localparam int unsigned DIFF_W = SYM_TIME_W + 2;
  localparam logic signed [DIFF_W-1:0] TIME_HALF = DIFF_W'(SYM_TIME_MOD / 2);
  localparam logic signed [DIFF_W-1:0] TIME_HALF_NEG = -DIFF_W'(SYM_TIME_MOD / 2);
  localparam logic signed [DIFF_W-1:0] TIME_MOD_NEG = -DIFF_W'(SYM_TIME_MOD);

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;

  typedef struct packed {
    dl_ver_t               cur_ver;
    logic                  cur_load;
    slot_idx_t             cur_slot;
    dl_ver_t               pend_ver;
    logic [SYM_TIME_W-1:0] pend_time;
    logic                  pend_load;
    slot_idx_t             pend_slot;
  } entry_t;

  function automatic logic [SYM_TIME_W-1:0] sym_time(logic [SLOT_W-1:0] slot,
                                                     logic [SYM_W-1:0] symbol);
    return SYM_TIME_W'({slot, 4'b0}) - SYM_TIME_W'({slot, 1'b0}) + SYM_TIME_W'(symbol);
  endfunction

  // switch state
  entry_t      [ NUM_GROUP-1:0] table_q;

  // events in port order
  logic                         acc_valid_q;
  acc_t                         acc_q;
  logic        [SYM_TIME_W-1:0] acc_time_q;
  logic                         occ_valid_q;
  logic                         occ_fetch_q;
  logic        [   GROUP_W-1:0] occ_group_q;
  logic        [     REL_W-1:0] occ_rel_q;

  entry_t                       acc_old;
  entry_t                       acc_new;
  entry_t                       occ_old;
  entry_t                       occ_new;
  logic signed [    DIFF_W-1:0] occ_diff;
  logic                         activated;

  // landing commit
  entry_t                       land_old;
  entry_t                       land_base;
  entry_t                       land_new;
  logic                         land_promoted;
  logic                         land_pend_tag;
  logic                         land_cur_tag;
  logic                         land_pend;
  logic                         land_cur;

  // event registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_q       <= '0;
      acc_time_q  <= '0;
      occ_valid_q <= 1'b0;
      occ_fetch_q <= 1'b0;
      occ_group_q <= '0;
      occ_rel_q   <= '0;
    end else begin
      acc_valid_q <= acc_valid;
      occ_valid_q <= occ_valid;
      if (acc_valid) begin
        acc_q      <= acc;
        acc_time_q <= sym_time(acc.slot, acc.symbol);
      end
      if (occ_valid) begin
        occ_fetch_q <= occ.fetch;
        occ_group_q <= occ.group;
        occ_rel_q   <= REL_W'(sym_time(occ.slot, occ.symbol)) - REL_W'(dl_switch);
      end
    end
  end

  // counted SRS group
  assign acc_old = table_q[acc_q.group];
  assign cancel  = acc_valid_q && acc_old.pend_ver.valid;

  always_comb begin
    acc_new                 = acc_old;
    acc_new.pend_ver.valid  = 1'b1;
    acc_new.pend_ver.slot   = acc_q.slot;
    acc_new.pend_ver.symbol = acc_q.symbol;
    acc_new.pend_time       = acc_time_q;
    acc_new.pend_load       = 1'b0;
  end

  // Promotion compares the occurrence time less dl_switch with the pending SRS time. The
  // difference lies between -SYM_TIME_MOD - 14 and SYM_TIME_MOD, and the activation is at or
  // before the occurrence when the difference modulo SYM_TIME_MOD is below half the range.
  assign occ_old = (acc_valid_q && acc_q.group == occ_group_q) ? acc_new : table_q[occ_group_q];
  assign occ_diff = signed'(DIFF_W'(signed'(occ_rel_q))) - signed'(DIFF_W'(occ_old.pend_time));
  assign activated = (occ_diff >= 0 && occ_diff < TIME_HALF) ||
      (occ_diff >= TIME_MOD_NEG && occ_diff < TIME_HALF_NEG);
  assign promote = occ_valid_q && occ_old.pend_ver.valid && activated;

  always_comb begin
    occ_new = occ_old;
    if (promote) begin
      occ_new.cur_ver   = occ_old.pend_ver;
      occ_new.cur_load  = occ_old.pend_load;
      occ_new.cur_slot  = occ_old.pend_slot;
      occ_new.pend_ver  = '0;
      occ_new.pend_time = '0;
      occ_new.pend_load = 1'b0;
    end
  end

  assign hit = occ_new.cur_ver.valid && occ_new.cur_load;
  assign fetch_start = occ_valid_q && occ_fetch_q && hit;

  assign answer_valid = occ_valid_q;
  assign answer_group = occ_group_q;
  assign answer_ver = occ_new.cur_ver;
  assign answer_slot = occ_new.cur_slot;

  // landing commit, after the acc and the promotion of its cycle
  assign land_old = (acc_valid_q && acc_q.group == land_group) ? acc_new : table_q[land_group];
  assign land_promoted = promote && occ_group_q == land_group;
  assign land_base = land_promoted ? occ_new : land_old;
  assign land_pend_tag = land_old.pend_ver.valid && land_old.pend_ver.slot == land_slot &&
      land_old.pend_ver.symbol == land_symbol;
  assign land_cur_tag = land_old.cur_ver.valid && land_old.cur_ver.slot == land_slot &&
      land_old.cur_ver.symbol == land_symbol;
  assign land_pend = land && land_pend_tag && !land_promoted;
  assign land_cur = land && (land_promoted ? land_pend_tag : (land_cur_tag && !land_pend_tag));

  always_comb begin
    land_new = land_base;
    if (land_pend) begin
      land_new.pend_load = 1'b1;
      land_new.pend_slot = land_new_slot;
    end else if (land_cur) begin
      land_new.cur_load = 1'b1;
      land_new.cur_slot = land_new_slot;
    end
  end

  // table write, the commit's entry carries the acc and promotion of its group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUP; g++) begin
        if (land && land_group == GROUP_W'(g)) begin
          table_q[g] <= land_new;
        end else if (occ_valid_q && occ_group_q == GROUP_W'(g)) begin
          table_q[g] <= occ_new;
        end else if (acc_valid_q && acc_q.group == GROUP_W'(g)) begin
          table_q[g] <= acc_new;
        end
      end
    end
  end

  // replaced slots, applied to the free list one cycle later
  always_comb begin
    free_valid[0] = cancel && acc_old.pend_load;
    free_slot[0]  = acc_old.pend_slot;
    free_valid[1] = promote && occ_old.cur_load;
    free_slot[1]  = occ_old.cur_slot;
    free_valid[2] = land;
    free_slot[2]  = land_new_slot;
    if (land_pend) begin
      free_valid[2] = land_base.pend_load;
      free_slot[2]  = land_base.pend_slot;
    end else if (land_cur) begin
      free_valid[2] = land_base.cur_load;
      free_slot[2]  = land_base.cur_slot;
    end
  end

`ifndef SYNTHESIS
  logic [GROUP_W-1:0] last_occ_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_occ_group_q <= '0;
    end else begin
      last_occ_group_q <= occ_group_q;
    end
  end

  // invariants
  logic [NUM_GROUP-1:0] entry_ok;
  logic                 range_ok;

  // an entry without a version holds no weights, and the pending time follows its tag
  for (genvar g = 0; g < NUM_GROUP; g++) begin : g_entry
    assign entry_ok[g] = (table_q[g].cur_ver.valid || (!table_q[g].cur_load &&
        table_q[g].cur_ver == '0)) && (table_q[g].pend_ver.valid || (!table_q[g].pend_load &&
        table_q[g].pend_ver == '0)) && (!table_q[g].pend_ver.valid || table_q[g].pend_time ==
        sym_time(
        table_q[g].pend_ver.slot, table_q[g].pend_ver.symbol
    )) && (!table_q[g].cur_load || 32'(table_q[g].cur_slot) < NUM_SLOT) &&
        (!table_q[g].pend_load || 32'(table_q[g].pend_slot) < NUM_SLOT);
  end

  assign range_ok = (!acc_valid_q || 32'(acc_q.group) < NUM_GROUP) &&
      (!occ_valid_q || 32'(occ_group_q) < NUM_GROUP);

`ifdef FORMAL
  // one-expression forms for the Yosys proof
  f_entry :
  assert property (@(posedge clk) !rst_n || &entry_ok);
  f_range :
  assert property (@(posedge clk) !rst_n || range_ok);
`else
  // senders
  a_acc_group :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> 32'(acc.group) < NUM_GROUP);
  a_occ_group :
  assert property (@(posedge clk) disable iff (!rst_n) occ_valid |-> 32'(occ.group) < NUM_GROUP);

  // switch state
  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n) &entry_ok);
  a_range :
  assert property (@(posedge clk) disable iff (!rst_n) range_ok);
  a_promote :
  assert property (@(posedge clk) disable iff (!rst_n)
    promote |=> table_q[last_occ_group_q].cur_ver.valid &&
    !table_q[last_occ_group_q].pend_ver.valid);
`endif
`endif

endmodule
