module olm_top_cover
  import olm_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   soft_rst,
    input logic                                   s_ul_ant_tvalid,
    input logic                                   m_ul_layer_tvalid,
    input logic                                   m_ul_layer_tready,
    input logic      [$bits(ul_layer_user_t)-1:0] m_ul_layer_tuser,
    input logic                                   m_ul_layer_tlast,
    input logic                                   s_dl_layer_tvalid,
    input logic                                   m_dl_ant_tvalid,
    input logic                                   m_dl_ant_tready,
    input logic      [  $bits(dl_ant_user_t)-1:0] m_dl_ant_tuser,
    input logic                                   m_dl_ant_tlast,
    input logic                                   s_apb_psel,
    input logic                                   s_apb_penable,
    input logic                                   s_apb_pready,
    input logic                                   s_apb_pslverr,
    input ing_evt_t                               ing_evt,
    input seq_evt_t                               seq_evt,
    input ulap_evt_t                              ulap_evt,
    input dlap_evt_t                              dlap_evt,
    input logic                                   ws_ul_timeout
);

  ul_layer_user_t user;
  logic           accepted;
  dl_ant_user_t   dl_user;
  logic           dl_accepted;

  assign user        = ul_layer_user_t'(m_ul_layer_tuser);
  assign accepted    = m_ul_layer_tvalid && m_ul_layer_tready;
  assign dl_user     = dl_ant_user_t'(m_dl_ant_tuser);
  assign dl_accepted = m_dl_ant_tvalid && m_dl_ant_tready;

  // output occurrences
  c_out_weights :
  cover property (@(posedge clk) accepted && user.ver.valid);
  c_out_missing :
  cover property (@(posedge clk) accepted && user.flags[0]);
  c_out_zero_layers :
  cover property (@(posedge clk) accepted && !user.ver.valid && !user.flags[0]);
  c_out_pivot :
  cover property (@(posedge clk) accepted && user.flags[1]);
  c_out_saturation :
  cover property (@(posedge clk) accepted && user.flags[2]);
  c_out_second_dmrs :
  cover property (@(posedge clk) accepted && user.ver.valid && user.ver.idx);
  c_out_slot_wrap :
  cover property (@(posedge clk)
      accepted && user.ver.valid && (user.ver.slot == '1) && (user.slot == '0));
  c_out_tlast_273 :
  cover property (@(posedge clk) accepted && m_ul_layer_tlast && (user.subc == SC_W'(3275)));

  // output backpressure
  c_out_held :
  cover property (@(posedge clk) m_ul_layer_tvalid && !m_ul_layer_tready);
  c_fifo_drop :
  cover property (@(posedge clk) ulap_evt.fifo_drop);

  // CE drop causes
  c_ce_no_slot :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_NO_SLOT));
  c_ce_length :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_LENGTH));
  c_ce_symbol :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_SYMBOL));
  c_ce_late :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_LATE));
  c_ce_disabled :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_DISABLED));
  c_ce_group :
  cover property (@(posedge clk) ing_evt.ce_drop && (ing_evt.ce_cause == CE_GROUP));

  // uplink framing
  c_ul_drop :
  cover property (@(posedge clk) ing_evt.ul_drop);
  c_ul_framing :
  cover property (@(posedge clk) ing_evt.ul_framing);
  c_ul_length :
  cover property (@(posedge clk) ing_evt.ul_length);
  c_ul_lone :
  cover property (@(posedge clk) ing_evt.ul_lone);

  // weights
  c_pivot_event :
  cover property (@(posedge clk) seq_evt.pivot);
  c_hold_timeout :
  cover property (@(posedge clk) ws_ul_timeout);

  // resets under traffic
  c_rst_n_in_traffic :
  cover property (@(posedge clk) !rst_n && s_ul_ant_tvalid);
  c_soft_reset_in_traffic :
  cover property (@(posedge clk) soft_rst && s_ul_ant_tvalid);
  c_soft_reset_offered_beat :
  cover property (@(posedge clk) soft_rst && m_ul_layer_tvalid && !m_ul_layer_tready);

  // downlink outputs
  c_dl_out_weights :
  cover property (@(posedge clk) dl_accepted && (dl_user.ver != '0));
  c_dl_out_second_commit :
  cover property (@(posedge clk) dl_accepted && (dl_user.ver == 16'd2));
  c_dl_out_missing :
  cover property (@(posedge clk) dl_accepted && dl_user.flags[0]);
  c_dl_out_zero_layers :
  cover property (@(posedge clk) dl_accepted && (dl_user.ver == '0) && !dl_user.flags[0]);
  c_dl_out_pivot :
  cover property (@(posedge clk) dl_accepted && dl_user.flags[1]);
  c_dl_out_tlast_273 :
  cover property (@(posedge clk)
      dl_accepted && m_dl_ant_tlast && dl_user.half && (dl_user.subc == SC_W'(3275)));
  c_dl_out_held :
  cover property (@(posedge clk) m_dl_ant_tvalid && !m_dl_ant_tready);
  c_dl_fifo_drop :
  cover property (@(posedge clk) dlap_evt.fifo_drop);

  // downlink framing
  c_dl_drop :
  cover property (@(posedge clk) ing_evt.dl_drop);
  c_dl_framing :
  cover property (@(posedge clk) ing_evt.dl_framing);
  c_dl_overflow :
  cover property (@(posedge clk) ing_evt.dl_overflow);

  // downlink resets under traffic
  c_dl_rst_n_in_traffic :
  cover property (@(posedge clk) !rst_n && s_dl_layer_tvalid);
  c_dl_soft_reset_in_traffic :
  cover property (@(posedge clk) soft_rst && s_dl_layer_tvalid);
  c_dl_soft_reset_offered_beat :
  cover property (@(posedge clk) soft_rst && m_dl_ant_tvalid && !m_dl_ant_tready);

  // register access
  c_apb_error :
  cover property (@(posedge clk) s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr);

endmodule

bind olm_top olm_top_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .soft_rst         (soft_rst),
    .s_ul_ant_tvalid  (s_ul_ant_tvalid),
    .m_ul_layer_tvalid(m_ul_layer_tvalid),
    .m_ul_layer_tready(m_ul_layer_tready),
    .m_ul_layer_tuser (m_ul_layer_tuser),
    .m_ul_layer_tlast (m_ul_layer_tlast),
    .s_dl_layer_tvalid(s_dl_layer_tvalid),
    .m_dl_ant_tvalid  (m_dl_ant_tvalid),
    .m_dl_ant_tready  (m_dl_ant_tready),
    .m_dl_ant_tuser   (m_dl_ant_tuser),
    .m_dl_ant_tlast   (m_dl_ant_tlast),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .ing_evt          (ing_evt),
    .seq_evt          (seq_evt),
    .ulap_evt         (ulap_evt),
    .dlap_evt         (dlap_evt),
    .ws_ul_timeout    (ws_ul_timeout)
);
