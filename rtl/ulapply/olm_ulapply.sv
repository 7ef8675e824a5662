module olm_ulapply
  import olm_pkg::*;
  import olm_apply_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic  clk,
    // the assertions sample the asynchronous resets in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic  rst_n,
    input logic  out_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // only the PRB count and the LLR clip are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // tagged uplink beats
    input logic                    ul_valid,
    input olm_cfg#(CFG)::ul_beat_t ul_beat,

    // weight prefetch
    output logic                   pf_req_valid,
    input  logic                   pf_req_ready,
    output pf_req_t                pf_req,
    input  logic                   pf_row_valid,
    input  olm_cfg#(CFG)::pf_row_t pf_row,
    input  logic                   pub_valid,
    input  pub_t                   pub,

    // detected layers
    output logic                          m_ul_layer_tvalid,
    input  logic                          m_ul_layer_tready,
    output olm_cfg#(CFG)::ul_out_beat_t   m_ul_layer_tdata,
    output olm_cfg#(CFG)::ul_layer_user_t m_ul_layer_tuser,
    output logic                          m_ul_layer_tlast,

    output ulap_evt_t evt
);

  localparam sizes_t SZ = olm_sizes(CFG);
  localparam int unsigned NL = SZ.num_layer;
  localparam int unsigned NA = SZ.ant_per_beat;
  localparam int unsigned NUM_BUF = 2;
  localparam int unsigned PROD_W = 2 * SZ.sample_w + 1;
  localparam int unsigned SUM_W = PROD_W + $clog2(NA);
  localparam int unsigned DET_W = SUM_W + $clog2(BEATS_PER_SC);
  localparam int unsigned SAT_W = $clog2(NL + 1);
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SHIFT_W = 6;

  typedef olm_cfg#(CFG)::layer_beat_t layer_beat_t;
  typedef olm_cfg#(CFG)::ant_beat_t ant_beat_t;
  typedef olm_cfg#(CFG)::ul_layer_user_t user_t;
  typedef olm_cfg#(CFG)::ul_side_row_t side_row_t;

  // pipeline stages, counted from the cycle in which a beat is presented
  localparam int unsigned CMUL_LAT = 4;
  localparam int unsigned TREE_LAT = ($clog2(NA) + 1) / 2;
  localparam int unsigned SCALE_LAT = 3;
  localparam int unsigned STAGE_ACC = 1 + CMUL_LAT + TREE_LAT + 1;
  localparam int unsigned STAGE_OUT = STAGE_ACC + SCALE_LAT;
  localparam int unsigned STAGE_WRITE = STAGE_OUT + KBEST_DEPTH + 1;
  localparam int unsigned KL = SZ.kbest_layers;
  localparam int unsigned DELAY_SLOTS = 16;
  localparam int unsigned DELAY_IDX_W = $clog2(DELAY_SLOTS);

  if (SZ.num_ant != BEATS_PER_SC * NA) begin : g_beat_check
    $error("olm_ulapply: num_ant must be two beats of ant_per_beat antennas");
  end

  // the linear delay reuses a slot after DELAY_SLOTS output beats, at least two cycles apart
  if (2 * DELAY_SLOTS <= KBEST_DEPTH) begin : g_delay_check
    $error("olm_ulapply: the linear delay needs more slots for KBEST_DEPTH");
  end

  if ($bits(ul_side_layer_t) * (NL + 1) > SZ.ws_row_w) begin : g_side_check
    $error(
        "olm_ulapply: the sideband row of num_layer + 1 words of 64 bits must fit one weight row"
    );
  end

  if (CFG.out_fifo_depth < 4 || (CFG.out_fifo_depth & (CFG.out_fifo_depth - 1)) != 0) begin : g_fifo_check
    $error("olm_ulapply: out_fifo_depth must be a power of two of at least 4");
  end

  typedef struct packed {
    logic                                  valid;
    logic                                  out;
    logic                                  half;
    logic                                  last;
    mode_e                                 mode;
    logic                                  sel;
    logic [olm_kbest_pkg::QUEUE_IDX_W-1:0] rec_index;
    logic [SLOT_W-1:0]                     slot;
    logic [SYM_W-1:0]                      symbol;
    logic [SC_W-1:0]                       subc;
  } stage_t;

  typedef olm_cfg#(CFG)::ul_out_beat_t out_beat_t;
  typedef olm_cfg#(CFG)::kbest_rec_t kbest_rec_t;

  typedef struct packed {
    logic      last;
    user_t     user;
    out_beat_t data;
  } entry_t;

  // a linear beat on its way past the search
  typedef struct packed {
    logic             kbest;
    logic [SAT_W-1:0] sat_count;
    entry_t           entry;
  } delayed_t;

  // sideband kept with each weight buffer
  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic [SCALE_W-1:0] scale;
    layer_side_t        gain_nvar;
  } side_layer_t;

  typedef struct packed {
    kbest_rec_t           rec;
    logic                 det;
    ver_t                 ver;
    logic                 pivot;
    logic [LAYERS_W-1:0]  layers;
    side_layer_t [NL-1:0] layer;
  } side_t;

  ul_tag_t tag;
  assign tag = ul_beat.tag;

  // group occurrence
  logic                        start;
  logic                        weights_ok;
  logic                        swap;
  mode_e                       beat_mode;
  logic                        beat_sel;
  logic                        start_missing;
  logic  [        GROUP_W-1:0] next_group;

  logic                        cur_sel;
  logic                        nxt_complete;
  logic  [        GROUP_W-1:0] nxt_group;
  logic                        row_we;
  logic                        row_we_buf;
  logic  [SZ.ws_row_idx_w-1:0] row_we_idx;
  side_t [        NUM_BUF-1:0] side;

  // a row written in this cycle still lands in the next buffer, so it blocks the swap
  assign weights_ok = nxt_complete && !row_we && (nxt_group == tag.group) &&
                      tag.req_ver.valid && (side[!cur_sel].ver == tag.req_ver);

  olm_apply_track #(
      .CFG(CFG)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .n_prb     (ctrl.n_prb),
      .in_valid  (ul_valid),
      .in_first  (tag.grp_first),
      .in_slot   (tag.slot),
      .in_symbol (tag.symbol),
      .in_group  (tag.group),
      .in_layers (tag.layers),
      .weights_ok(weights_ok),
      .cur_sel   (cur_sel),
      .start     (start),
      .next_group(next_group),
      .swap      (swap),
      .beat_mode (beat_mode),
      .beat_sel  (beat_sel),
      .missing   (start_missing)
  );

  // sideband of an arriving row
  // the reserved bits, group number and pivot mask of the sideband row are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  side_row_t side_row;
  /* verilator lint_on UNUSEDSIGNAL */
  side_t     side_fields;
  side_t     side_in;

  assign side_row = side_row_t'(pf_row.data);

  always_comb begin
    side_fields.rec    = kbest_rec_t'(pf_row.data[SZ.ws_rec_lsb+:$bits(kbest_rec_t)]);
    side_fields.det    = side_row.grp.det;
    side_fields.ver    = pf_row.ver;
    side_fields.pivot  = side_row.grp.pivot_flag;
    side_fields.layers = side_row.grp.layers;
    for (int k = 0; k < NL; k++) begin
      side_fields.layer[k].shift          = side_row.layer[k].shift;
      side_fields.layer[k].scale          = side_row.layer[k].scale;
      side_fields.layer[k].gain_nvar.gain = side_row.layer[k].gain;
      side_fields.layer[k].gain_nvar.nvar = side_row.layer[k].nvar;
    end
  end

  // where the record has a row of its own, the sideband row is held until the record row comes
  if (SZ.ws_rec_row == SZ.ws_side_row) begin : g_rec_in_side
    assign side_in = side_fields;
  end else begin : g_rec_row
    side_t side_held;

    always_ff @(posedge clk) begin
      if (row_we && (32'(row_we_idx) == SZ.ws_side_row)) begin
        side_held <= side_fields;
      end
    end

    always_comb begin
      side_in     = side_held;
      side_in.rec = side_fields.rec;
    end
  end

  // weight buffers and prefetch
  ant_beat_t [NL-1:0] rd_weight;
  stage_t             stage_q   [1:STAGE_OUT];
  ant_beat_t          sample_q;
  logic               side_busy;

  olm_apply_wbuf #(
      .CFG      (CFG),
      .side_t   (side_t),
      .SIDE_READ(STAGE_OUT)
  ) u_wbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .start_next  (next_group),
      .swap        (swap),
      .cur_sel     (cur_sel),
      .nxt_complete(nxt_complete),
      .nxt_group   (nxt_group),
      .row_we      (row_we),
      .row_we_buf  (row_we_buf),
      .row_we_idx  (row_we_idx),
      .pf_req_valid(pf_req_valid),
      .pf_req_ready(pf_req_ready),
      .pf_req      (pf_req),
      .pf_row_valid(pf_row_valid),
      .pf_row      (pf_row),
      .pub_valid   (pub_valid),
      .pub         (pub),
      .side_in     (side_in),
      .side_busy   (side_busy),
      .rd_sel      (stage_q[1].sel),
      .rd_half     (stage_q[1].half),
      .rd_weight   (rd_weight),
      .side        (side)
  );

  // record of an occurrence, captured at its first output beat
  logic                                  rec_capture;
  logic                                  occ_captured;
  logic [olm_kbest_pkg::QUEUE_IDX_W-1:0] occ_index;
  logic [olm_kbest_pkg::QUEUE_IDX_W-1:0] rec_index;

  assign rec_capture = ul_valid && tag.half && tag.pair_ok && (start || !occ_captured);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_captured <= 1'b0;
      occ_index    <= '0;
    end else if (ul_valid) begin
      occ_captured <= rec_capture || (occ_captured && !start);
      if (rec_capture) begin
        occ_index <= rec_index;
      end
    end
  end

  // beat markers
  stage_t stage_in;

  always_comb begin
    stage_in           = '0;
    stage_in.valid     = ul_valid;
    stage_in.out       = ul_valid && tag.half && tag.pair_ok;
    stage_in.half      = tag.half;
    stage_in.last      = tag.sym_last;
    stage_in.mode      = beat_mode;
    stage_in.sel       = beat_sel;
    stage_in.rec_index = rec_capture ? rec_index : occ_index;
    stage_in.slot      = tag.slot;
    stage_in.symbol    = tag.symbol;
    stage_in.subc      = tag.subc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= STAGE_OUT; i++) begin
        stage_q[i] <= '0;
      end
    end else begin
      stage_q[1] <= stage_in;
      for (int i = 2; i <= STAGE_OUT; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ul_valid) begin
      sample_q <= ul_beat.data;
    end
  end

  // output beats before the output stage still read the sideband of their buffer
  always_comb begin
    side_busy = stage_in.out && (beat_sel == row_we_buf);
    for (int i = 1; i < STAGE_OUT; i++) begin
      side_busy |= stage_q[i].out && (stage_q[i].sel == row_we_buf);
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
  logic        [NL-1:0][SCALE_W-1:0] acc_scale;
  logic        [NL-1:0][SHIFT_W-1:0] acc_shift;
  layer_beat_t                       scaled;
  logic        [NL-1:0]              scaled_sat;

  always_comb begin
    for (int k = 0; k < NL; k++) begin
      acc_scale[k] = side[stage_q[STAGE_ACC].sel].layer[k].scale;
      acc_shift[k] = side[stage_q[STAGE_ACC].sel].layer[k].shift;
    end
  end

  olm_apply_scale #(
      .CFG (CFG),
      .IN_W(DET_W),
      .N   (NL)
  ) u_scale (
      .clk     (clk),
      .acc_re  (acc_re),
      .acc_im  (acc_im),
      .scale   (acc_scale),
      .shift   (acc_shift),
      .out_data(scaled),
      .out_sat (scaled_sat)
  );

  // output beat and sideband
  mode_e              out_mode;
  // the record went into the search queue at the occurrence's first output beat
  /* verilator lint_off UNUSEDSIGNAL */
  side_t              out_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [   NL-1:0] layer_on;
  logic               kbest_on;
  user_t              out_user;
  entry_t             entry;
  logic   [SAT_W-1:0] sat_count;

  assign out_mode = stage_q[STAGE_OUT].mode;
  assign out_side = side[stage_q[STAGE_OUT].sel];
  assign kbest_on = (out_mode == MODE_USE) && out_side.det && (out_side.layers != '0) &&
                    (32'(out_side.layers) <= KL);

  always_comb begin
    for (int k = 0; k < NL; k++) begin
      layer_on[k] = (out_mode == MODE_USE) && (k < 32'(out_side.layers));
    end
  end

  olm_apply_tag #(
      .user_t   (user_t),
      .version_t(ver_t),
      .N        (NL)
  ) u_tag (
      .mode     (out_mode),
      .slot     (stage_q[STAGE_OUT].slot),
      .symbol   (stage_q[STAGE_OUT].symbol),
      .subc     (stage_q[STAGE_OUT].subc),
      .pivot    (out_side.pivot),
      .ver      (out_side.ver),
      .sat      (scaled_sat & layer_on),
      .user     (out_user),
      .sat_count(sat_count)
  );

  // a K-best beat keeps the tag and flags, and its LLRs replace the layers after the search
  always_comb begin
    entry                      = '0;
    entry.last                 = stage_q[STAGE_OUT].last;
    entry.user                 = out_user;
    entry.user.flags[FLAG_LLR] = kbest_on;
    for (int k = 0; k < NL; k++) begin
      if (layer_on[k] && !kbest_on) begin
        entry.data[k*SZ.cplx_w+:SZ.cplx_w] = scaled[k*SZ.cplx_w+:SZ.cplx_w];
        entry.user.side[k]                 = out_side.layer[k].gain_nvar;
      end
    end
  end

  // K-best search on the scaled estimates of the leading layers
  logic      [KL-1:0][SZ.cplx_w-1:0] search_est;
  logic                              search_valid;
  out_beat_t                         search_llr;

  assign search_est = scaled[KL*SZ.cplx_w-1:0];

  olm_kbest #(
      .CFG(CFG)
  ) u_kbest (
      .clk       (clk),
      .rst_n     (rst_n),
      .llr_clip  (ctrl.llr_clip),
      .rec_valid (rec_capture),
      .rec       (side[beat_sel].rec),
      .rec_mods  (tag.mods),
      .rec_layers(side[beat_sel].layers),
      .rec_index (rec_index),
      .in_valid  (stage_q[STAGE_OUT].out),
      .in_index  (stage_q[STAGE_OUT].rec_index),
      .in_est    (search_est),
      .out_valid (search_valid),
      .out_llr   (search_llr)
  );

  // linear beats wait beside the search in a ring of slots
  logic     [DELAY_IDX_W-1:0]                  delay_slot;
  logic     [  KBEST_DEPTH:1]                  delay_valid_q;
  logic     [KBEST_DEPTH-1:1][DELAY_IDX_W-1:0] delay_slot_q;
  delayed_t                                    delayed_in;
  delayed_t                                    delayed_out;

  assign delayed_in = '{kbest: kbest_on, sat_count: sat_count, entry: entry};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_slot    <= '0;
      delay_valid_q <= '0;
    end else begin
      if (stage_q[STAGE_OUT].out) begin
        delay_slot <= delay_slot + 1'b1;
      end
      delay_valid_q <= {delay_valid_q[KBEST_DEPTH-1:1], stage_q[STAGE_OUT].out};
    end
  end

  always_ff @(posedge clk) begin
    delay_slot_q <= {delay_slot_q[KBEST_DEPTH-2:1], delay_slot};
  end

  olm_ram_1r1w #(
      .DEPTH(DELAY_SLOTS),
      .WIDTH($bits(delayed_t))
  ) u_delay (
      .clk  (clk),
      .we   (stage_q[STAGE_OUT].out),
      .waddr(delay_slot),
      .wdata(delayed_in),
      .re   (delay_valid_q[KBEST_DEPTH-1]),
      .raddr(delay_slot_q[KBEST_DEPTH-1]),
      .rdata(delayed_out)
  );

  // output select by the detector the beat carried
  entry_t             entry_out;
  entry_t             entry_q;
  logic               entry_valid_q;
  logic   [SAT_W-1:0] sat_count_q;

  always_comb begin
    entry_out = delayed_out.entry;
    if (delayed_out.kbest) begin
      entry_out.data = search_llr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
      sat_count_q   <= '0;
    end else begin
      entry_valid_q <= delay_valid_q[KBEST_DEPTH];
      sat_count_q   <= delay_valid_q[KBEST_DEPTH] ? delayed_out.sat_count : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (delay_valid_q[KBEST_DEPTH]) begin
      entry_q <= entry_out;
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

  a_search_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) search_valid == delay_valid_q[KBEST_DEPTH]);

  // the weight rows are read in stage 1
  a_weight_row_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_we && (32'(row_we_idx) < NL) |-> !(ul_valid && (beat_sel == row_we_buf)));
`endif

endmodule
