module olm_ingress_dl
  import olm_pkg::*;
  import olm_ingress_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type beat_t = olm_pkg::dl_beat_t,
    parameter type user_t = olm_pkg::dl_layer_user_t,
    parameter type req_t = olm_pkg::alloc_req_t,
    parameter type rsp_t = olm_pkg::alloc_rsp_t
) (
    input  logic                     clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                     enable,
    input  logic  [        SC_W-1:0] sc_limit,
    input  logic                     s_tvalid,
    input  logic  [LAYER_BEAT_W-1:0] s_tdata,
    input  user_t                    s_tuser,
    input  logic                     s_tlast,
    output logic                     dl_valid,
    output beat_t                    dl_beat,
    output logic                     req_valid,
    output req_t                     req,
    // only the layer count of the beat's own slot is used
    // verilator lint_off UNUSEDSIGNAL
    input  rsp_t                     rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     evt_drop,
    output logic                     evt_framing,
    output logic                     evt_overflow,
    output logic  [      SLOT_W-1:0] evt_ov_slot,
    output logic  [       SYM_W-1:0] evt_ov_symbol,
    output logic  [        SC_W-1:0] evt_ov_subc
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
  logic                     in_valid;
  logic                     in_enable;
  user_t                    in_user;
  logic                     in_last;
  logic  [LAYER_BEAT_W-1:0] in_data;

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

  // framing state, updated by every enabled beat in range
  logic              unchecked;
  logic              prev_last;
  logic [SLOT_W-1:0] prev_slot;
  logic [ SYM_W-1:0] prev_symbol;
  logic [  SC_W-1:0] prev_subc;

  logic              beat_on;
  logic              beat_off;
  logic              in_range;
  logic              check;
  logic              expect_ok;
  logic              last_bad;
  logic              overflow;
  logic              send;
  logic              tag_valid;

  assign beat_on  = in_valid && in_enable;
  assign beat_off = in_valid && !in_enable;
  assign in_range = in_user.subc < sc_limit;
  assign check    = beat_on && in_range;
  assign last_bad = in_last && (in_user.subc != sc_limit - 1'b1);

  always_comb begin
    if (prev_last) begin
      expect_ok = in_user.subc == '0;
    end else begin
      expect_ok = (in_user.slot == prev_slot) && (in_user.symbol == prev_symbol) &&
                  (in_user.subc == prev_subc + 1'b1);
    end
  end

  // the tag stage holds the beat accepted in the cycle before
  assign overflow = check && tag_valid;
  assign send     = check && !tag_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unchecked   <= 1'b1;
      prev_last   <= 1'b0;
      prev_slot   <= '0;
      prev_symbol <= '0;
      prev_subc   <= '0;
    end else if (beat_off) begin
      unchecked <= 1'b1;
    end else if (check) begin
      unchecked   <= 1'b0;
      prev_last   <= in_last;
      prev_slot   <= in_user.slot;
      prev_symbol <= in_user.symbol;
      prev_subc   <= in_user.subc;
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop     <= 1'b0;
      evt_framing  <= 1'b0;
      evt_overflow <= 1'b0;
    end else begin
      evt_drop     <= beat_off;
      evt_framing  <= beat_on && (!in_range || last_bad || (!unchecked && !expect_ok));
      evt_overflow <= overflow;
    end
  end

  always_ff @(posedge clk) begin
    if (overflow) begin
      evt_ov_slot   <= in_user.slot;
      evt_ov_symbol <= in_user.symbol;
      evt_ov_subc   <= in_user.subc;
    end
  end

  // tag stage
  logic                       grp_first;
  logic                       last_valid;
  logic    [      SLOT_W-1:0] last_slot;
  logic    [       SYM_W-1:0] last_symbol;
  logic    [     GROUP_W-1:0] last_group;
  logic    [      PROD_W-1:0] group_prod;
  dl_tag_t                    tag;
  logic    [LAYER_BEAT_W-1:0] tag_data;

  assign group_prod = PROD_W'(in_user.subc[SC_W-1:GROUP_SHIFT]) * PROD_W'(RECIP);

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
      tag.group    <= GROUP_W'(group_prod >> RECIP_SHIFT);
      tag.sym_last <= in_last;
      tag_data     <= in_data;
    end
  end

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

  // layer count lookup at the first beat of each occurrence
  assign req_valid = tag_valid && grp_first;

  always_comb begin
    req       = '0;
    req.slot  = tag.slot;
    req.group = tag.group;
  end

  // wait for the lookup, two cycles
  logic                       wait_valid[2];
  dl_tag_t                    wait_tag  [2];
  logic    [LAYER_BEAT_W-1:0] wait_data [2];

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

  // the first beat's layer count holds for the occurrence
  logic    [LAYERS_W-1:0] held_layers;
  logic    [LAYERS_W-1:0] new_layers;
  dl_tag_t                out_tag;

  assign new_layers = rsp.cur_hit ? rsp.cur.dl_layers : '0;

  always_comb begin
    out_tag        = wait_tag[1];
    out_tag.layers = wait_tag[1].grp_first ? new_layers : held_layers;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_layers <= '0;
    end else if (wait_valid[1] && wait_tag[1].grp_first) begin
      held_layers <= new_layers;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_valid <= 1'b0;
    end else begin
      dl_valid <= wait_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    if (wait_valid[1]) begin
      dl_beat.tag  <= out_tag;
      dl_beat.data <= wait_data[1];
    end
  end

`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dl_valid |=> !dl_valid);
  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) send |=> !send);
  a_overflow_cause :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> $past(send));
  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> (32'(group_prod >> RECIP_SHIFT) <
                                                               MAX_GROUP));
  a_layers_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_valid |-> (32'(dl_beat.tag.layers) <= NUM_LAYER));
  a_lookup_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_valid[1] && wait_tag[1].grp_first |-> $past(
      req_valid, 2
  ));
`endif

endmodule
