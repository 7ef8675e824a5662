module olm_ulapply
  import olm_pkg::*;
  import olm_apply_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type ul_beat_t = olm_pkg::ul_beat_t,
    parameter type pf_req_t = olm_pkg::pf_req_t,
    parameter type pf_row_t = olm_pkg::pf_row_t,
    parameter type pub_t = olm_pkg::pub_t,
    parameter type evt_t = olm_pkg::ulap_evt_t
) (
    input logic  clk,
    // the assertions sample the asynchronous resets in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic  rst_n,
    input logic  out_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // only the PRB count is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // tagged uplink beats
    input logic     ul_valid,
    input ul_beat_t ul_beat,

    // weight prefetch
    output logic    pf_req_valid,
    input  logic    pf_req_ready,
    output pf_req_t pf_req,
    input  logic    pf_row_valid,
    input  pf_row_t pf_row,
    input  logic    pub_valid,
    input  pub_t    pub,

    // detected layers
    output logic                              m_ul_layer_tvalid,
    input  logic                              m_ul_layer_tready,
    output logic [          LAYER_BEAT_W-1:0] m_ul_layer_tdata,
    output logic [$bits(ul_layer_user_t)-1:0] m_ul_layer_tuser,
    output logic                              m_ul_layer_tlast,

    output evt_t evt
);

  localparam int unsigned NL = CFG.num_layer;
  localparam int unsigned NUM_BUF = 2;
  localparam int unsigned PROD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned SUM_W = PROD_W + $clog2(CFG.ant_per_beat);
  localparam int unsigned DET_W = SUM_W + $clog2(CFG.num_ant / CFG.ant_per_beat);
  localparam int unsigned SAT_W = $clog2(NL + 1);

  // pipeline stages, counted from the cycle in which a beat is presented
  localparam int unsigned CMUL_LAT = 4;
  localparam int unsigned TREE_LAT = ($clog2(CFG.ant_per_beat) + 1) / 2;
  localparam int unsigned SCALE_LAT = 3;
  localparam int unsigned STAGE_ACC = 1 + CMUL_LAT + TREE_LAT + 1;
  localparam int unsigned STAGE_OUT = STAGE_ACC + SCALE_LAT;
  localparam int unsigned STAGE_WRITE = STAGE_OUT + 1;

  typedef struct packed {
    logic              valid;
    logic              out;
    logic              half;
    logic              last;
    mode_e             mode;
    logic              sel;
    logic [SLOT_W-1:0] slot;
    logic [SYM_W-1:0]  symbol;
    logic [SC_W-1:0]   subc;
  } stage_t;

  typedef struct packed {
    logic                    last;
    ul_layer_user_t          user;
    logic [LAYER_BEAT_W-1:0] data;
  } entry_t;

  ul_tag_t tag;
  assign tag = ul_beat.tag;

  // group occurrence
  logic                     start;
  logic                     weights_ok;
  logic                     swap;
  mode_e                    beat_mode;
  logic                     beat_sel;
  logic                     start_missing;
  logic  [     GROUP_W-1:0] next_group;

  logic                     cur_sel;
  logic                     nxt_complete;
  logic  [     GROUP_W-1:0] nxt_group;
  ver_t                     nxt_ver;
  logic                     row_we;
  logic                     row_we_buf;
  logic  [WS_ROW_IDX_W-1:0] row_we_idx;

  // a row written in this cycle still lands in the next buffer, so it blocks the swap
  assign weights_ok = nxt_complete && !row_we && (nxt_group == tag.group) &&
                      tag.req_ver.valid && (nxt_ver == tag.req_ver);

  olm_apply_track #(
      .CFG  (CFG),
      .tag_t(ul_tag_t)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .n_prb     (ctrl.n_prb),
      .in_valid  (ul_valid),
      .tag       (tag),
      .weights_ok(weights_ok),
      .cur_sel   (cur_sel),
      .start     (start),
      .next_group(next_group),
      .swap      (swap),
      .beat_mode (beat_mode),
      .beat_sel  (beat_sel),
      .missing   (start_missing)
  );

  // weight buffers and prefetch
  logic        [        NL-1:0][ANT_BEAT_W-1:0]       rd_weight;
  logic        [   NUM_BUF-1:0][        NL-1:0][ 5:0] side_shift;
  logic        [   NUM_BUF-1:0][        NL-1:0][15:0] side_scale;
  layer_side_t [   NUM_BUF-1:0][        NL-1:0]       side_gain_nvar;
  logic        [   NUM_BUF-1:0][  LAYERS_W-1:0]       side_layers;
  logic        [   NUM_BUF-1:0]                       side_pivot;
  ver_t        [   NUM_BUF-1:0]                       buf_ver;

  stage_t                                             stage_q        [1:STAGE_WRITE];
  logic        [ANT_BEAT_W-1:0]                       sample_q;

  olm_ulapply_wbuf #(
      .CFG     (CFG),
      .pf_req_t(pf_req_t),
      .pf_row_t(pf_row_t),
      .pub_t   (pub_t)
  ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .start_next    (next_group),
      .swap          (swap),
      .cur_sel       (cur_sel),
      .nxt_complete  (nxt_complete),
      .nxt_group     (nxt_group),
      .nxt_ver       (nxt_ver),
      .row_we        (row_we),
      .row_we_buf    (row_we_buf),
      .row_we_idx    (row_we_idx),
      .pf_req_valid  (pf_req_valid),
      .pf_req_ready  (pf_req_ready),
      .pf_req        (pf_req),
      .pf_row_valid  (pf_row_valid),
      .pf_row        (pf_row),
      .pub_valid     (pub_valid),
      .pub           (pub),
      .rd_sel        (stage_q[1].sel),
      .rd_half       (stage_q[1].half),
      .rd_weight     (rd_weight),
      .side_shift    (side_shift),
      .side_scale    (side_scale),
      .side_gain_nvar(side_gain_nvar),
      .side_layers   (side_layers),
      .side_pivot    (side_pivot),
      .buf_ver       (buf_ver)
  );

  // beat markers
  stage_t stage_in;

  always_comb begin
    stage_in        = '0;
    stage_in.valid  = ul_valid;
    stage_in.out    = ul_valid && tag.half && tag.pair_ok;
    stage_in.half   = tag.half;
    stage_in.last   = tag.sym_last;
    stage_in.mode   = beat_mode;
    stage_in.sel    = beat_sel;
    stage_in.slot   = tag.slot;
    stage_in.symbol = tag.symbol;
    stage_in.subc   = tag.subc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= STAGE_WRITE; i++) begin
        stage_q[i] <= '0;
      end
    end else begin
      stage_q[1] <= stage_in;
      for (int i = 2; i <= STAGE_WRITE; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ul_valid) begin
      sample_q <= ul_beat.data;
    end
  end

  // products, adder trees and the two-beat sum
  logic signed [DET_W-1:0] acc_re[NL];
  logic signed [DET_W-1:0] acc_im[NL];

  olm_ulapply_array #(
      .CFG(CFG)
  ) u_array (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_q[1].valid),
      .in_half  (stage_q[1].half),
      .in_sample(sample_q),
      .in_weight(rd_weight),
      .acc_re   (acc_re),
      .acc_im   (acc_im)
  );

  // scale, round and saturate
  logic [LAYER_BEAT_W-1:0] scaled;
  logic [          NL-1:0] scaled_sat;

  olm_ulapply_scale #(
      .CFG  (CFG),
      .DET_W(DET_W)
  ) u_scale (
      .clk     (clk),
      .acc_re  (acc_re),
      .acc_im  (acc_im),
      .scale   (side_scale[stage_q[STAGE_ACC].sel]),
      .shift   (side_shift[stage_q[STAGE_ACC].sel]),
      .out_data(scaled),
      .out_sat (scaled_sat)
  );

  // output beat and sideband
  mode_e                      out_mode;
  logic                       out_sel;
  logic           [   NL-1:0] layer_on;
  ul_layer_user_t             out_user;
  entry_t                     entry;
  entry_t                     entry_q;
  logic                       entry_valid_q;
  logic           [SAT_W-1:0] sat_count;
  logic           [SAT_W-1:0] sat_count_q;

  assign out_mode = stage_q[STAGE_OUT].mode;
  assign out_sel  = stage_q[STAGE_OUT].sel;

  always_comb begin
    for (int k = 0; k < NL; k++) begin
      layer_on[k] = (out_mode == MODE_USE) && (k < 32'(side_layers[out_sel]));
    end
  end

  olm_apply_tag #(
      .user_t   (ul_layer_user_t),
      .version_t(ver_t),
      .N        (NL)
  ) u_tag (
      .mode     (out_mode),
      .slot     (stage_q[STAGE_OUT].slot),
      .symbol   (stage_q[STAGE_OUT].symbol),
      .subc     (stage_q[STAGE_OUT].subc),
      .pivot    (side_pivot[out_sel]),
      .ver      (buf_ver[out_sel]),
      .sat      (scaled_sat & layer_on),
      .user     (out_user),
      .sat_count(sat_count)
  );

  always_comb begin
    entry      = '0;
    entry.last = stage_q[STAGE_OUT].last;
    entry.user = out_user;
    for (int k = 0; k < NL; k++) begin
      if (layer_on[k]) begin
        entry.data[k*CPLX_W+:CPLX_W] = scaled[k*CPLX_W+:CPLX_W];
        entry.user.side[k]           = side_gain_nvar[out_sel][k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      sat_count_q   <= '0;
    end else begin
      entry_valid_q <= stage_q[STAGE_OUT].out;
      sat_count_q   <= stage_q[STAGE_OUT].out ? sat_count : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[STAGE_OUT].out) begin
      entry_q <= entry;
    end
  end

  // elastic output FIFO
  logic   fifo_drop;
  entry_t m_entry;

  olm_ulapply_fifo #(
      .T    (entry_t),
      .DEPTH(CFG.out_fifo_depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .out_rst_n(out_rst_n),
      .in_valid (entry_valid_q),
      .in_data  (entry_q),
      .in_drop  (fifo_drop),
      .m_valid  (m_ul_layer_tvalid),
      .m_ready  (m_ul_layer_tready),
      .m_data   (m_entry)
  );

  assign m_ul_layer_tdata = m_entry.data;
  assign m_ul_layer_tuser = m_entry.user;
  assign m_ul_layer_tlast = m_entry.last;

  // events
  localparam int unsigned SAT_COUNT_W = $bits(evt.sat_count);

  if (SAT_COUNT_W < SAT_W) begin : g_sat_count_check
    $error("olm_ulapply: evt.sat_count is too narrow for num_layer");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.missing     <= start_missing;
      evt.sat_count   <= SAT_COUNT_W'(sat_count_q);
      evt.fifo_drop   <= fifo_drop;
      evt.drop_slot   <= entry_q.user.slot;
      evt.drop_symbol <= entry_q.user.symbol;
      evt.drop_subc   <= entry_q.user.subc;
    end
  end

`ifndef SYNTHESIS
  // shadow of the paired beats, independent of the stage markers
  logic [STAGE_WRITE-1:0] shadow_out;
  logic [       SC_W-1:0] shadow_subc[STAGE_WRITE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_out <= '0;
    end else begin
      shadow_out <= {shadow_out[STAGE_WRITE-2:0], ul_valid && tag.half && tag.pair_ok};
    end
  end

  always_ff @(posedge clk) begin
    shadow_subc[0] <= tag.subc;
    for (int i = 1; i < STAGE_WRITE; i++) begin
      shadow_subc[i] <= shadow_subc[i-1];
    end
  end

  a_one_output_per_pair :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid_q == shadow_out[STAGE_WRITE-1]);

  a_constant_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid_q |-> (entry_q.user.subc == shadow_subc[STAGE_WRITE-1]));

  // the weight rows are read in stage 1, the sideband up to the output stage
  a_weight_row_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_we && (32'(row_we_idx) < NL) |-> !(ul_valid && (beat_sel == row_we_buf)));

  logic side_busy;

  always_comb begin
    side_busy = ul_valid && stage_in.out && (beat_sel == row_we_buf);
    for (int i = 1; i < STAGE_OUT; i++) begin
      side_busy |= stage_q[i].out && (stage_q[i].sel == row_we_buf);
    end
  end

  a_side_row_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_we && (32'(row_we_idx) == NL) |-> !side_busy);
`endif

endmodule
