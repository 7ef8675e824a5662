module olm_ingress_ul
  import olm_pkg::*;
  import olm_ingress_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type user_t = olm_pkg::ul_ant_user_t,
    parameter type req_t = olm_pkg::alloc_req_t,
    parameter type rsp_t = olm_pkg::alloc_rsp_t,
    localparam int unsigned COUNT_W = $clog2(
        2 * olm_sizes(CFG).sc_per_group * olm_sizes(CFG).max_group + 1
    )
) (
    input  logic                                   clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                   sys_rst_n,
    input  logic                                   enable,
    input  logic                     [   SC_W-1:0] sc_limit,
    input  logic                     [COUNT_W-1:0] beat_limit,
    input  logic                                   s_tvalid,
    input  olm_cfg#(CFG)::ant_beat_t               s_tdata,
    input  user_t                                  s_tuser,
    input  logic                                   s_tlast,
    output logic                                   ul_valid,
    output olm_cfg#(CFG)::ul_beat_t                ul_beat,
    output logic                                   slot_valid,
    output logic                     [ SLOT_W-1:0] slot,
    output logic                                   req_valid,
    output req_t                                   req,
    input  rsp_t                                   rsp,
    output logic                                   evt_drop,
    output logic                                   evt_framing,
    output logic                                   evt_length,
    output logic                                   evt_lone
);

  localparam sizes_t SZ = olm_sizes(CFG);

  typedef olm_cfg#(CFG)::ant_beat_t ant_beat_t;

  // input register, group and tag stage
  logic                    in_valid;
  logic                    in_enable;
  user_t                   in_user;
  logic                    in_last;
  logic      [GROUP_W-1:0] group;
  logic                    send;
  ul_tag_t                 send_tag;
  logic                    tag_valid;
  logic      [ SLOT_W-1:0] tag_slot;
  logic      [GROUP_W-1:0] tag_group;
  // verilator lint_off UNUSEDSIGNAL
  // every uplink beat looks up its group, the flag only travels with the tag
  logic                    grp_first;
  // verilator lint_on UNUSEDSIGNAL
  logic                    wait_valid;
  ul_tag_t                 wait_tag;
  ant_beat_t               wait_data;

  olm_ingress_stream #(
      .CFG   (CFG),
      .user_t(user_t),
      .tag_t (ul_tag_t),
      .DATA_W(SZ.ant_beat_w)
  ) u_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .s_tvalid  (s_tvalid),
      .s_tdata   (s_tdata),
      .s_tuser   (s_tuser),
      .s_tlast   (s_tlast),
      .in_valid  (in_valid),
      .in_enable (in_enable),
      .in_user   (in_user),
      .in_last   (in_last),
      .in_group  (group),
      .send      (send),
      .send_tag  (send_tag),
      .tag_valid (tag_valid),
      .tag_slot  (tag_slot),
      .tag_group (tag_group),
      .grp_first (grp_first),
      .wait_valid(wait_valid),
      .wait_tag  (wait_tag),
      .wait_data (wait_data)
  );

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
  logic               sym_start;
  logic [COUNT_W-1:0] count_now;
  logic               length_bad;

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

  // Events and the boundary strobe are kept through the soft reset, so that a beat presented
  // in the cycle before the reset is still reported and still makes its slot boundary.
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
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

  // tag of a beat in range
  always_comb begin
    send_tag          = '0;
    send_tag.slot     = in_user.slot;
    send_tag.symbol   = in_user.symbol;
    send_tag.subc     = in_user.subc;
    send_tag.half     = in_user.half;
    send_tag.group    = group;
    send_tag.sym_last = in_last;
    send_tag.pair_ok  = pair;
  end

  // every tagged beat drives the slot boundary and looks up its group
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      slot_valid <= 1'b0;
    end else begin
      slot_valid <= send;
    end
  end

  assign slot      = tag_slot;
  assign req_valid = tag_valid;

  always_comb begin
    req       = '0;
    req.slot  = tag_slot;
    req.group = tag_group;
  end

  // required version, layer count and modulation orders
  ul_tag_t out_tag;

  always_comb begin
    out_tag = wait_tag;
    out_tag.layers = rsp.cur_hit ? rsp.cur.ul_layers : '0;
    out_tag.mods = rsp.cur_hit ? rsp.cur.mods : '0;
    out_tag.req_ver = required_version(
      wait_tag.slot,
      wait_tag.symbol,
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
      ul_valid <= wait_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wait_valid) begin
      ul_beat.tag  <= out_tag;
      ul_beat.data <= wait_data;
    end
  end

`ifndef SYNTHESIS
  a_pair_half :
  assert property (@(posedge clk) disable iff (!rst_n) wait_valid && wait_tag.pair_ok |-> wait_tag.half);
  a_open_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) open_half |-> !waiting);
  a_layers_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ul_valid |-> (32'(ul_beat.tag.layers) <= SZ.num_layer));
  a_slot_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_valid |-> req_valid && (req.slot == slot));
`endif

endmodule
