module olm_dlapply
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type dl_beat_t = olm_pkg::dl_beat_t,
    parameter type pf_req_t = olm_pkg::pf_req_t,
    parameter type pf_row_t = olm_pkg::pf_row_t,
    parameter type pub_t = olm_pkg::pub_t,
    parameter type evt_t = olm_pkg::dlap_evt_t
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

    // tagged layer beats
    input logic     dl_valid,
    input dl_beat_t dl_beat,

    // weight prefetch
    output logic    pf_req_valid,
    input  logic    pf_req_ready,
    output pf_req_t pf_req,
    input  logic    pf_row_valid,
    input  pf_row_t pf_row,
    input  logic    pub_valid,
    input  pub_t    pub,

    // precoded antennas
    output logic                            m_dl_ant_tvalid,
    input  logic                            m_dl_ant_tready,
    output logic [          ANT_BEAT_W-1:0] m_dl_ant_tdata,
    output logic [$bits(dl_ant_user_t)-1:0] m_dl_ant_tuser,
    output logic                            m_dl_ant_tlast,

    output evt_t evt
);

  localparam int unsigned NL = CFG.num_layer;
  localparam int unsigned NA = CFG.ant_per_beat;
  localparam int unsigned NUM_BUF = 2;
  localparam int unsigned NUM_HALF = 2;
  localparam int unsigned PROD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned SUM_W = PROD_W + $clog2(NL);
  localparam int unsigned GROUP_SHIFT = $clog2(CFG.prb_per_group);
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SAT_W = $clog2(NA + 1);

  // pipeline stages of half 0, counted from the cycle a beat is presented
  localparam int unsigned CMUL_LAT = 4;
  localparam int unsigned TREE_LAT = ($clog2(NL) + 1) / 2;
  localparam int unsigned SCALE_LAT = 3;
  localparam int unsigned STAGE_ACC = 1 + CMUL_LAT + TREE_LAT;
  localparam int unsigned STAGE_OUT = STAGE_ACC + SCALE_LAT;
  localparam int unsigned STAGE_WRITE = STAGE_OUT + NUM_HALF;

  // scale instances per antenna beat, each takes NUM_LAYER values
  localparam int unsigned SCALE_N = NUM_LAYER;
  localparam int unsigned NUM_SCALE = NA / SCALE_N;

  if (CFG.prb_per_group != (1 << GROUP_SHIFT)) begin : g_group_check
    $error("olm_dlapply: prb_per_group must be a power of two");
  end

  if ((NA * CPLX_W != ANT_BEAT_W) || (NA % SCALE_N != 0)) begin : g_beat_check
    $error("olm_dlapply: ant_per_beat must fill an antenna beat");
  end

  typedef enum logic [1:0] {
    MODE_USE     = 2'd0,
    MODE_MISSING = 2'd1,
    MODE_ZERO    = 2'd2
  } mode_e;

  typedef struct packed {
    logic              valid;
    logic              half;
    logic              last;
    mode_e             mode;
    logic              sel;
    logic [SLOT_W-1:0] slot;
    logic [SYM_W-1:0]  symbol;
    logic [SC_W-1:0]   subc;
  } lane_t;

  typedef struct packed {
    logic                  last;
    dl_ant_user_t          user;
    logic [ANT_BEAT_W-1:0] data;
  } beat_t;

  dl_tag_t tag;
  assign tag = dl_beat.tag;

  // group occurrence
  logic                     cur_valid;
  mode_e                    cur_mode;
  logic  [      SLOT_W-1:0] cur_slot;
  logic  [       SYM_W-1:0] cur_symbol;
  logic  [     GROUP_W-1:0] cur_group;
  logic                     start;
  logic                     weights_ok;
  mode_e                    start_mode;
  mode_e                    beat_mode;
  logic                     swap;
  logic                     beat_sel;
  logic  [       PRB_W-1:0] last_prb;
  logic  [     GROUP_W-1:0] last_group;
  logic  [     GROUP_W-1:0] next_group;

  logic                     cur_sel;
  logic                     nxt_complete;
  logic  [     GROUP_W-1:0] nxt_group;
  logic                     row_we;
  logic                     row_we_buf;
  logic  [WS_ROW_IDX_W-1:0] row_we_idx;
  // only the valid bit of the next version is checked
  /* verilator lint_off UNUSEDSIGNAL */
  ver_t                     nxt_ver;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start = dl_valid && (!cur_valid || tag.grp_first || (tag.group != cur_group) ||
                              (tag.symbol != cur_symbol) || (tag.slot != cur_slot));

  // a row written in this cycle still lands in the next buffer and blocks the swap
  assign weights_ok = nxt_complete && !row_we && (nxt_group == tag.group) && nxt_ver.valid;

  always_comb begin
    if (tag.layers == '0) begin
      start_mode = MODE_ZERO;
    end else if (weights_ok) begin
      start_mode = MODE_USE;
    end else begin
      start_mode = MODE_MISSING;
    end
  end

  assign swap = start && (start_mode == MODE_USE);
  assign beat_mode = start ? start_mode : cur_mode;
  assign beat_sel = swap ? !cur_sel : cur_sel;

  // group after the running one, wrapping after the partial last group
  assign last_prb = (ctrl.n_prb == '0) ? '0 : ctrl.n_prb - 1'b1;
  assign last_group = GROUP_W'(last_prb >> GROUP_SHIFT);
  assign next_group = (tag.group >= last_group) ? '0 : tag.group + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid  <= 1'b0;
      cur_mode   <= MODE_MISSING;
      cur_slot   <= '0;
      cur_symbol <= '0;
      cur_group  <= '0;
    end else if (start) begin
      cur_valid  <= 1'b1;
      cur_mode   <= start_mode;
      cur_slot   <= tag.slot;
      cur_symbol <= tag.symbol;
      cur_group  <= tag.group;
    end
  end

  // weight buffers and prefetch
  lane_t                                           lane_q       [1:STAGE_OUT];
  logic        [     NL-1:0][ANT_BEAT_W-1:0]       rd_weight;

  // unused uplink sideband outputs of the shared buffers, and the version bits besides the count
  /* verilator lint_off UNUSEDSIGNAL */
  ver_t        [NUM_BUF-1:0]                       buf_ver;
  logic        [NUM_BUF-1:0][        NL-1:0][ 5:0] ul_shift;
  logic        [NUM_BUF-1:0][        NL-1:0][15:0] ul_scale;
  layer_side_t [NUM_BUF-1:0][        NL-1:0]       ul_gain_nvar;
  logic        [NUM_BUF-1:0][  LAYERS_W-1:0]       ul_layers;
  logic        [NUM_BUF-1:0]                       ul_pivot;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .rd_sel        (lane_q[1].sel),
      .rd_half       (lane_q[1].half),
      .rd_weight     (rd_weight),
      .side_shift    (ul_shift),
      .side_scale    (ul_scale),
      .side_gain_nvar(ul_gain_nvar),
      .side_layers   (ul_layers),
      .side_pivot    (ul_pivot),
      .buf_ver       (buf_ver)
  );

  // downlink sideband per buffer, only scale, shift and pivot flag are kept
  /* verilator lint_off UNUSEDSIGNAL */
  dl_side_row_t                            side_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [NUM_BUF-1:0][SCALE_W-1:0] side_scale;
  logic         [NUM_BUF-1:0][SHIFT_W-1:0] side_shift;
  logic         [NUM_BUF-1:0]              side_pivot;

  assign side_in = dl_side_row_t'(pf_row.data);

  always_ff @(posedge clk) begin
    if (row_we && (32'(row_we_idx) == NL)) begin
      side_scale[row_we_buf] <= side_in.grp.scale;
      side_shift[row_we_buf] <= side_in.grp.shift;
      side_pivot[row_we_buf] <= side_in.grp.pivot_flag;
    end
  end

  // lane markers, half 0 then half 1 of each layer beat
  lane_t                 lane_in;
  logic  [NL*CPLX_W-1:0] layer_q;

  always_comb begin
    lane_in = '0;
    if (dl_valid) begin
      lane_in.valid  = 1'b1;
      lane_in.last   = tag.sym_last;
      lane_in.mode   = beat_mode;
      lane_in.sel    = beat_sel;
      lane_in.slot   = tag.slot;
      lane_in.symbol = tag.symbol;
      lane_in.subc   = tag.subc;
    end else if (lane_q[1].valid && !lane_q[1].half) begin
      lane_in      = lane_q[1];
      lane_in.half = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= STAGE_OUT; i++) begin
        lane_q[i] <= '0;
      end
    end else begin
      lane_q[1] <= lane_in;
      for (int i = 2; i <= STAGE_OUT; i++) begin
        lane_q[i] <= lane_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dl_valid) begin
      layer_q <= dl_beat.data[NL*CPLX_W-1:0];
    end
  end

  // products and adder trees over the layers
  logic signed [SUM_W-1:0] acc_re[NA];
  logic signed [SUM_W-1:0] acc_im[NA];

  olm_dlapply_array #(
      .CFG(CFG)
  ) u_array (
      .clk      (clk),
      .in_layer (layer_q),
      .in_weight(rd_weight),
      .acc_re   (acc_re),
      .acc_im   (acc_im)
  );

  // power scale, rounding and saturation
  logic [ANT_BEAT_W-1:0] scaled;
  logic [        NA-1:0] scaled_sat;
  logic [   SCALE_W-1:0] acc_scale;
  logic [   SHIFT_W-1:0] acc_shift;

  assign acc_scale = side_scale[lane_q[STAGE_ACC].sel];
  assign acc_shift = side_shift[lane_q[STAGE_ACC].sel];

  for (genvar s = 0; s < NUM_SCALE; s++) begin : g_scale
    logic signed [SUM_W-1:0] part_re[SCALE_N];
    logic signed [SUM_W-1:0] part_im[SCALE_N];

    for (genvar i = 0; i < SCALE_N; i++) begin : g_part
      assign part_re[i] = acc_re[s*SCALE_N+i];
      assign part_im[i] = acc_im[s*SCALE_N+i];
    end

    olm_ulapply_scale #(
        .CFG  (CFG_DEFAULT),
        .DET_W(SUM_W)
    ) u_scale (
        .clk     (clk),
        .acc_re  (part_re),
        .acc_im  (part_im),
        .scale   ({SCALE_N{acc_scale}}),
        .shift   ({SCALE_N{acc_shift}}),
        .out_data(scaled[s*LAYER_BEAT_W+:LAYER_BEAT_W]),
        .out_sat (scaled_sat[s*SCALE_N+:SCALE_N])
    );
  end

  // output beats
  lane_t                out_lane;
  logic                 out_use;
  logic  [      NA-1:0] sat_on;
  logic  [   SAT_W-1:0] sat_count;
  beat_t                out_beat;
  beat_t [NUM_HALF-1:0] entry_q;
  logic                 entry_valid_q;

  assign out_lane = lane_q[STAGE_OUT];
  assign out_use  = (out_lane.mode == MODE_USE);
  assign sat_on   = out_use ? scaled_sat : '0;

  always_comb begin
    sat_count = '0;
    for (int a = 0; a < NA; a++) begin
      sat_count = sat_count + SAT_W'(sat_on[a]);
    end
  end

  always_comb begin
    out_beat                          = '0;
    out_beat.last                     = out_lane.last && out_lane.half;
    out_beat.user.slot                = out_lane.slot;
    out_beat.user.symbol              = out_lane.symbol;
    out_beat.user.subc                = out_lane.subc;
    out_beat.user.half                = out_lane.half;
    out_beat.user.flags[FLAG_MISSING] = (out_lane.mode == MODE_MISSING);
    if (out_use) begin
      out_beat.data                   = scaled;
      out_beat.user.flags[FLAG_PIVOT] = side_pivot[out_lane.sel];
      out_beat.user.flags[FLAG_SAT]   = |sat_on;
      out_beat.user.ver               = buf_ver[out_lane.sel].slot;
    end
  end

  always_ff @(posedge clk) begin
    if (out_lane.valid) begin
      entry_q[out_lane.half] <= out_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= out_lane.valid && out_lane.half;
    end
  end

  // elastic output FIFO
  logic  fifo_drop;
  beat_t m_beat;

  olm_dlapply_fifo #(
      .T    (beat_t),
      .DEPTH(CFG.out_fifo_depth / NUM_HALF)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .out_rst_n(out_rst_n),
      .in_valid (entry_valid_q),
      .in_data  (entry_q),
      .in_drop  (fifo_drop),
      .m_valid  (m_dl_ant_tvalid),
      .m_ready  (m_dl_ant_tready),
      .m_data   (m_beat)
  );

  assign m_dl_ant_tdata = m_beat.data;
  assign m_dl_ant_tuser = m_beat.user;
  assign m_dl_ant_tlast = m_beat.last;

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.missing     <= start && (start_mode == MODE_MISSING);
      evt.sat_count   <= out_lane.valid ? 6'(sat_count) : '0;
      evt.fifo_drop   <= fifo_drop;
      evt.drop_slot   <= fifo_drop ? entry_q[1].user.slot : '0;
      evt.drop_symbol <= fifo_drop ? entry_q[1].user.symbol : '0;
      evt.drop_subc   <= fifo_drop ? entry_q[1].user.subc : '0;
    end
  end

`ifndef SYNTHESIS
  // shadow of the accepted beats, independent of the lane markers
  logic [STAGE_WRITE-1:0] shadow_valid;
  logic [       SC_W-1:0] shadow_subc  [STAGE_WRITE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= {shadow_valid[STAGE_WRITE-2:0], dl_valid};
    end
  end

  logic [SC_W-1:0] lane_subc_q;

  always_ff @(posedge clk) begin
    lane_subc_q    <= lane_q[1].subc;
    shadow_subc[0] <= tag.subc;
    for (int i = 1; i < STAGE_WRITE; i++) begin
      shadow_subc[i] <= shadow_subc[i-1];
    end
  end

  a_beat_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dl_valid |=> !dl_valid);

  a_one_entry_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid_q == shadow_valid[STAGE_WRITE-1]);

  a_constant_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid_q |-> (entry_q[0].user.subc == shadow_subc[STAGE_WRITE-1]) &&
      (entry_q[1].user.subc == shadow_subc[STAGE_WRITE-1]) &&
      !entry_q[0].user.half && entry_q[1].user.half);

  a_two_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_q[1].valid && !lane_q[1].half |=> lane_q[1].valid && lane_q[1].half &&
      (lane_q[1].subc == lane_subc_q));

  // weight rows are read in the two cycles after a beat, the sideband up to the output stage
  a_weight_row_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_we && (32'(row_we_idx) < NL) |->
      !(dl_valid && (beat_sel == row_we_buf)) &&
      !(lane_q[1].valid && !lane_q[1].half && (lane_q[1].sel == row_we_buf)));

  logic side_busy;

  always_comb begin
    side_busy = dl_valid && (beat_mode == MODE_USE) && (beat_sel == row_we_buf);
    for (int i = 1; i <= STAGE_OUT; i++) begin
      side_busy |= lane_q[i].valid && (lane_q[i].mode == MODE_USE) && (lane_q[i].sel == row_we_buf);
    end
  end

  a_side_row_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_we && (32'(row_we_idx) == NL) |-> !side_busy);
`endif

endmodule
