module olm_ingress_dl
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type user_t = olm_pkg::dl_layer_user_t,
    parameter type req_t = olm_pkg::alloc_req_t,
    parameter type rsp_t = olm_pkg::alloc_rsp_t
) (
    input  logic                                    clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                    sys_rst_n,
    input  logic                                    enable,
    input  logic                       [  SC_W-1:0] sc_limit,
    input  logic                                    s_tvalid,
    input  olm_cfg#(CFG)::layer_beat_t              s_tdata,
    input  user_t                                   s_tuser,
    input  logic                                    s_tlast,
    output logic                                    dl_valid,
    output olm_cfg#(CFG)::dl_beat_t                 dl_beat,
    output logic                                    slot_valid,
    output logic                       [SLOT_W-1:0] slot,
    output logic                                    req_valid,
    output req_t                                    req,
    // only the layer count of the beat's own slot is used
    // verilator lint_off UNUSEDSIGNAL
    input  rsp_t                                    rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    evt_drop,
    output logic                                    evt_framing,
    output logic                                    evt_overflow,
    output logic                       [SLOT_W-1:0] evt_ov_slot,
    output logic                       [ SYM_W-1:0] evt_ov_symbol,
    output logic                       [  SC_W-1:0] evt_ov_subc
);

  localparam sizes_t SZ = olm_sizes(CFG);

  typedef olm_cfg#(CFG)::layer_beat_t layer_beat_t;

  // input register, group and tag stage
  logic                      in_valid;
  logic                      in_enable;
  user_t                     in_user;
  logic                      in_last;
  logic        [GROUP_W-1:0] group;
  logic                      send;
  dl_tag_t                   send_tag;
  logic                      tag_valid;
  logic        [ SLOT_W-1:0] tag_slot;
  logic        [GROUP_W-1:0] tag_group;
  logic                      grp_first;
  logic                      wait_valid;
  dl_tag_t                   wait_tag;
  layer_beat_t               wait_data;

  olm_ingress_stream #(
      .CFG   (CFG),
      .user_t(user_t),
      .tag_t (dl_tag_t),
      .DATA_W(SZ.layer_beat_w)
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

  // events are kept through the soft reset, as on the uplink
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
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

  // tag of an accepted beat
  always_comb begin
    send_tag          = '0;
    send_tag.slot     = in_user.slot;
    send_tag.symbol   = in_user.symbol;
    send_tag.subc     = in_user.subc;
    send_tag.group    = group;
    send_tag.sym_last = in_last;
  end

  // Every accepted beat drives the slot boundary in the cycle of its lookup, as on the uplink,
  // so a first beat that causes a boundary reads the tables after it. The strobe is kept
  // through the soft reset for a beat accepted in the cycle before it.
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      slot_valid <= 1'b0;
    end else begin
      slot_valid <= send;
    end
  end

  assign slot = tag_slot;

  // layer count lookup at the first beat of each occurrence
  assign req_valid = tag_valid && grp_first;

  always_comb begin
    req       = '0;
    req.slot  = tag_slot;
    req.group = tag_group;
  end

  // the first beat's layer count holds for the occurrence
  logic    [LAYERS_W-1:0] held_layers;
  logic    [LAYERS_W-1:0] new_layers;
  dl_tag_t                out_tag;

  assign new_layers = rsp.cur_hit ? rsp.cur.dl_layers : '0;

  always_comb begin
    out_tag        = wait_tag;
    out_tag.layers = wait_tag.grp_first ? new_layers : held_layers;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_layers <= '0;
    end else if (wait_valid && wait_tag.grp_first) begin
      held_layers <= new_layers;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_valid <= 1'b0;
    end else begin
      dl_valid <= wait_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wait_valid) begin
      dl_beat.tag  <= out_tag;
      dl_beat.data <= wait_data;
    end
  end

`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dl_valid |=> !dl_valid);
  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) send |=> !send);
  a_overflow_cause :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> $past(send));
  a_layers_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_valid |-> (32'(dl_beat.tag.layers) <= SZ.num_layer));
  a_slot_follows :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> tag_valid);
  a_lookup_first :
  assert property (@(posedge clk) disable iff (!rst_n) wait_valid && wait_tag.grp_first |-> $past(
      req_valid, 2
  ));
`endif

endmodule
