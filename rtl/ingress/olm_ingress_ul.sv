module olm_ingress_ul
  import olm_pkg::*;
  import olm_ingress_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type beat_t = olm_pkg::ul_beat_t,
    parameter type user_t = olm_pkg::ul_ant_user_t,
    parameter type req_t = olm_pkg::alloc_req_t,
    parameter type rsp_t = olm_pkg::alloc_rsp_t,
    localparam int unsigned COUNT_W = $clog2(2 * SC_PER_GROUP * MAX_GROUP + 1)
) (
    input  logic                   clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                   enable,
    input  logic  [      SC_W-1:0] sc_limit,
    input  logic  [   COUNT_W-1:0] beat_limit,
    input  logic                   s_tvalid,
    input  logic  [ANT_BEAT_W-1:0] s_tdata,
    input  user_t                  s_tuser,
    input  logic                   s_tlast,
    output logic                   ul_valid,
    output beat_t                  ul_beat,
    output logic                   slot_valid,
    output logic  [    SLOT_W-1:0] slot,
    output logic                   req_valid,
    output req_t                   req,
    input  rsp_t                   rsp,
    output logic                   evt_drop,
    output logic                   evt_framing,
    output logic                   evt_length,
    output logic                   evt_lone
);

  // subcarrier to group
  localparam int unsigned GROUP_SC = CFG.prb_per_group * CFG.sc_per_prb;
  localparam group_div_t GROUP_DIV = group_div(GROUP_SC);
  localparam int unsigned GROUP_SHIFT = GROUP_DIV.shift;
  localparam int unsigned RECIP_SHIFT = GROUP_DIV.recip_shift;
  localparam int unsigned RECIP = GROUP_DIV.recip;
  localparam int unsigned PROD_W = SC_W - GROUP_SHIFT + $clog2(RECIP + 1);

  if (!recip_exact(GROUP_SC)) begin : g_recip_check
    $error("group reciprocal is not exact for this group size");
  end

  // input register
  logic                   in_valid;
  logic                   in_enable;
  user_t                  in_user;
  logic                   in_last;
  logic  [ANT_BEAT_W-1:0] in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      in_enable <= 1'b0;
    end else begin
      in_valid  <= s_tvalid;
      in_enable <= enable;
    end
  end

  always_ff @(posedge clk) begin
    if (s_tvalid) begin
      in_user <= s_tuser;
      in_last <= s_tlast;
      in_data <= s_tdata;
    end
  end

  // framing state, updated by accepted beats only
  logic               waiting;
  logic               unchecked;
  logic               prev_last;
  logic [ SLOT_W-1:0] prev_slot;
  logic [  SYM_W-1:0] prev_symbol;
  logic [   SC_W-1:0] prev_subc;
  logic               prev_half;
  logic               open_half;
  logic               len_started;
  logic [COUNT_W-1:0] len_count;

  logic               beat_on;
  logic               beat_off;
  logic               in_range;
  logic               same_symbol;
  logic               expect_ok;
  logic               pair;
  logic               lone_second;
  logic               lone_first;
  logic               send;
  logic               sym_start;
  logic [COUNT_W-1:0] count_now;
  logic               length_bad;
  logic [ PROD_W-1:0] group_prod;
  logic [GROUP_W-1:0] group;

  assign beat_on     = in_valid && in_enable;
  assign beat_off    = in_valid && !in_enable;
  assign in_range    = in_user.subc < sc_limit;
  assign same_symbol = (in_user.slot == prev_slot) && (in_user.symbol == prev_symbol);
  assign sym_start   = (in_user.subc == '0) && !in_user.half;

  always_comb begin
    if (prev_last) begin
      expect_ok = sym_start;
    end else if (prev_half) begin
      expect_ok = same_symbol && (in_user.subc == prev_subc + 1'b1) && !in_user.half;
    end else begin
      expect_ok = same_symbol && (in_user.subc == prev_subc) && in_user.half;
    end
  end

  // a beat out of range is dropped before pairing, so it never splits a pair
  assign send        = beat_on && in_range;
  assign pair        = in_user.half && open_half && same_symbol && (in_user.subc == prev_subc);
  assign lone_second = send && in_user.half && !pair;
  assign lone_first  = send && open_half && !pair;

  assign count_now   = sym_start ? COUNT_W'(1) : len_count + COUNT_W'(len_count != '1);
  assign length_bad  = in_last && (sym_start || len_started) && (count_now != beat_limit);

  assign group_prod  = PROD_W'(in_user.subc[SC_W-1:GROUP_SHIFT]) * PROD_W'(RECIP);
  assign group       = GROUP_W'(group_prod >> RECIP_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting     <= 1'b1;
      unchecked   <= 1'b1;
      prev_last   <= 1'b0;
      prev_slot   <= '0;
      prev_symbol <= '0;
      prev_subc   <= '0;
      prev_half   <= 1'b0;
      open_half   <= 1'b0;
      len_started <= 1'b0;
      len_count   <= '0;
    end else if (beat_off) begin
      waiting     <= 1'b1;
      unchecked   <= 1'b1;
      open_half   <= 1'b0;
      len_started <= 1'b0;
    end else if (beat_on) begin
      if (send) begin
        prev_last   <= in_last;
        prev_slot   <= in_user.slot;
        prev_symbol <= in_user.symbol;
        prev_subc   <= in_user.subc;
        prev_half   <= in_user.half;
        open_half   <= !in_user.half;
        unchecked   <= lone_second && !waiting;
        if (!in_user.half) begin
          waiting <= 1'b0;
        end else if (lone_second) begin
          waiting <= 1'b1;
        end
      end
      if (sym_start || len_started) begin
        len_count <= count_now;
      end
      if (in_last) begin
        len_started <= 1'b0;
      end else if (sym_start) begin
        len_started <= 1'b1;
      end
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop    <= 1'b0;
      evt_framing <= 1'b0;
      evt_length  <= 1'b0;
      evt_lone    <= 1'b0;
    end else begin
      evt_drop    <= beat_off;
      evt_framing <= beat_on && (!in_range || (!unchecked && !expect_ok));
      evt_length  <= beat_on && length_bad;
      evt_lone    <= lone_first || lone_second;
    end
  end

  // tag stage
  logic                     tag_valid;
  ul_tag_t                  tag;
  logic    [ANT_BEAT_W-1:0] tag_data;
  logic                     last_valid;
  logic    [    SLOT_W-1:0] last_slot;
  logic    [     SYM_W-1:0] last_symbol;
  logic    [   GROUP_W-1:0] last_group;
  logic                     grp_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
    end else begin
      tag_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      tag          <= '0;
      tag.slot     <= in_user.slot;
      tag.symbol   <= in_user.symbol;
      tag.subc     <= in_user.subc;
      tag.half     <= in_user.half;
      tag.group    <= group;
      tag.sym_last <= in_last;
      tag.pair_ok  <= pair;
      tag_data     <= in_data;
    end
  end

  // the group's first beat is where slot, symbol or group change
  assign grp_first = !last_valid || (tag.slot != last_slot) || (tag.symbol != last_symbol) ||
                     (tag.group != last_group);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid  <= 1'b0;
      last_slot   <= '0;
      last_symbol <= '0;
      last_group  <= '0;
    end else if (tag_valid) begin
      last_valid  <= 1'b1;
      last_slot   <= tag.slot;
      last_symbol <= tag.symbol;
      last_group  <= tag.group;
    end
  end

  // every tagged beat drives the slot boundary and looks up its group
  assign slot_valid = tag_valid;
  assign slot       = tag.slot;
  assign req_valid  = tag_valid;

  always_comb begin
    req       = '0;
    req.slot  = tag.slot;
    req.group = tag.group;
  end

  // wait for the lookup, two cycles
  logic                     wait_valid[2];
  ul_tag_t                  wait_tag  [2];
  logic    [ANT_BEAT_W-1:0] wait_data [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid[0] <= 1'b0;
      wait_valid[1] <= 1'b0;
    end else begin
      wait_valid[0] <= tag_valid;
      wait_valid[1] <= wait_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid) begin
      wait_tag[0]           <= tag;
      wait_tag[0].grp_first <= grp_first;
      wait_data[0]          <= tag_data;
    end
    if (wait_valid[0]) begin
      wait_tag[1]  <= wait_tag[0];
      wait_data[1] <= wait_data[0];
    end
  end

  // required version and layer count
  ul_tag_t out_tag;

  always_comb begin
    out_tag = wait_tag[1];
    out_tag.layers = rsp.cur_hit ? rsp.cur.ul_layers : '0;
    out_tag.req_ver = required_version(
      wait_tag[1].slot,
      wait_tag[1].symbol,
      rsp.cur_hit,
      rsp.cur.dmrs_mask,
      rsp.prev_hit,
      rsp.prev.dmrs_mask
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_valid <= 1'b0;
    end else begin
      ul_valid <= wait_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    if (wait_valid[1]) begin
      ul_beat.tag  <= out_tag;
      ul_beat.data <= wait_data[1];
    end
  end

`ifndef SYNTHESIS
  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> (32'(group) < MAX_GROUP));
  a_pair_half :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid && tag.pair_ok |-> tag.half);
  a_open_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) open_half |-> !waiting);
  a_layers_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ul_valid |-> (32'(ul_beat.tag.layers) <= NUM_LAYER));
  a_slot_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_valid |-> req_valid && (req.slot == slot));
`endif

endmodule
