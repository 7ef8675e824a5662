module olm_kbest
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned LEVELS = SZ.kbest_layers
) (
    input logic                  clk,
    // the assertions sample the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [LLR_CLIP_W-1:0] llr_clip,

    // record of a group occurrence
    input  logic                                        rec_valid,
    input  olm_cfg#(CFG)::kbest_rec_t                   rec,
    input  mods_t                                       rec_mods,
    input  logic                      [   LAYERS_W-1:0] rec_layers,
    output logic                      [QUEUE_IDX_W-1:0] rec_index,

    // estimates of a subcarrier
    input logic                                in_valid,
    input logic [QUEUE_IDX_W-1:0]              in_index,
    input logic [     LEVELS-1:0][2*EST_W-1:0] in_est,

    output logic                        out_valid,
    output olm_cfg#(CFG)::ul_out_beat_t out_llr
);

  typedef olm_kbest_types#(LEVELS)::entry_t entry_t;
  typedef olm_kbest_types#(LEVELS)::path_t path_t;

  // cycles of the front, of one level, and of the LLR stage
  localparam int unsigned FRONT = 2;
  localparam int unsigned LEVEL_LAT = 5;
  localparam int unsigned LLR_IN = FRONT + LEVEL_LAT * KBEST_MAX_LAYERS;
  localparam int unsigned SEARCH_OUT = FRONT + LEVEL_LAT * LEVELS;
  localparam int unsigned PAD = LLR_IN - SEARCH_OUT;
  localparam int unsigned DEPTH = LLR_IN + 2;
  localparam int unsigned LAST_READ = FRONT + LEVEL_LAT * (LEVELS - 1) + 1;

  if (CFG.kbest_survivors != SURVIVORS || CFG.kbest_children != CHILDREN) begin : g_shape_check
    $error("olm_kbest: the search is built for 8 survivors of 4 children each");
  end

  if (LEVELS < 1 || LEVELS > KBEST_MAX_LAYERS) begin : g_level_check
    $error("olm_kbest: kbest_layers must be 1 to 4");
  end

  if (DEPTH != KBEST_DEPTH) begin : g_depth_check
    $error("olm_kbest: the pipeline must take KBEST_DEPTH cycles");
  end

  // subcarrier markers, cycle c holds the subcarrier whose in_valid was c cycles ago
  logic [DEPTH:0]                  valid_q;
  logic [DEPTH:0][QUEUE_IDX_W-1:0] index_q;

  assign valid_q[0] = in_valid;
  assign index_q[0] = in_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[DEPTH:1] <= '0;
    end else begin
      valid_q[DEPTH:1] <= valid_q[DEPTH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    index_q[DEPTH:1] <= index_q[DEPTH-1:0];
  end

  // record queue
  logic   [QUEUE_IDX_W-1:0] wr_ptr;
  logic                     wr_valid;
  logic   [QUEUE_IDX_W-1:0] wr_index;
  entry_t                   wr_entry;
  entry_t [QUEUE_DEPTH-1:0] queue_q;

  assign rec_index = wr_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (rec_valid) begin
      wr_ptr <= wr_ptr + 1'b1;
    end
  end

  olm_kbest_scale #(
      .CFG(CFG)
  ) u_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .rec_valid (rec_valid),
      .rec       (rec),
      .rec_mods  (rec_mods),
      .rec_layers(rec_layers),
      .rec_index (wr_ptr),
      .wr_valid  (wr_valid),
      .wr_index  (wr_index),
      .wr_entry  (wr_entry)
  );

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_queue
    always_ff @(posedge clk) begin
      if (wr_valid && (wr_index == QUEUE_IDX_W'(e))) begin
        queue_q[e] <= wr_entry;
      end
    end
  end

  // queue entry of the subcarrier in each cycle of the pipeline
  entry_t [LAST_READ:0] entry;

  always_comb begin
    for (int c = 0; c <= LAST_READ; c++) begin
      entry[c] = queue_q[index_q[c]];
    end
  end

  // estimates in level order, products with the bias and the grid scale
  localparam int unsigned BPROD_W = BIAS_W + EST_W + 1;

  typedef logic signed [EST_W-1:0] est_t;
  typedef logic signed [BPROD_W-1:0] bprod_t;
  typedef logic signed [GRID_W-1:0] grid_t;

  est_t   [LEVELS-1:0] est_re;
  est_t   [LEVELS-1:0] est_im;
  bprod_t [LEVELS-1:0] bprod_re;
  bprod_t [LEVELS-1:0] bprod_im;
  grid_t  [LEVELS-1:0] grid_re;
  grid_t  [LEVELS-1:0] grid_im;

  function automatic grid_t grid(est_t value, mod_e mod);
    logic signed [EST_W+16:0] product;
    product = value * $signed({1'b0, kappa(mod)});
    return GRID_W'(product >>> 10);
  endfunction

  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      est_re[l] = '0;
      est_im[l] = '0;
      for (int i = 0; i < LEVELS; i++) begin
        if (l < 32'(entry[0].layers) && 32'(entry[0].layers) - 1 - l == i) begin
          est_re[l] = est_t'(in_est[i][EST_W-1:0]);
          est_im[l] = est_t'(in_est[i][2*EST_W-1:EST_W]);
        end
      end
      bprod_re[l] = BPROD_W'($signed({1'b0, entry[0].level[l].bias})) * BPROD_W'(est_re[l]);
      bprod_im[l] = BPROD_W'($signed({1'b0, entry[0].level[l].bias})) * BPROD_W'(est_im[l]);
      grid_re[l]  = grid(est_re[l], entry[0].level[l].mod);
      grid_im[l]  = grid(est_im[l], entry[0].level[l].mod);
    end
  end

  bprod_t [LEVELS-1:0] bprod_re1;
  bprod_t [LEVELS-1:0] bprod_im1;
  grid_t  [LEVELS-1:0] grid_re1;
  grid_t  [LEVELS-1:0] grid_im1;

  always_ff @(posedge clk) begin
    bprod_re1 <= bprod_re;
    bprod_im1 <= bprod_im;
    grid_re1  <= grid_re;
    grid_im1  <= grid_im;
  end

  // centre and box of the root, couplings times the estimates of the levels above
  localparam int unsigned QPROD_W = COUPLING_W + GRID_W + 1;
  localparam int unsigned QTERM_W = QPROD_W + 4;

  typedef logic signed [QPROD_W-1:0] qprod_t;
  typedef logic signed [QTERM_W-1:0] qterm_t;

  typedef struct packed {
    qprod_t re_re;
    qprod_t im_im;
    qprod_t re_im;
    qprod_t im_re;
  } qprod_set_t;

  centre_t                             root_centre;
  point_t                              root_base;
  qprod_set_t [LEVELS-1:0][LEVELS-1:0] qprod;

  function automatic logic signed [CENTRE_W-1:0] root_sat(bprod_t value);
    bprod_t scaled;
    scaled = value >>> 10;
    if (scaled > BPROD_W'(2 ** (CENTRE_W - 1) - 1)) return {1'b0, {(CENTRE_W - 1) {1'b1}}};
    if (scaled < -BPROD_W'(2 ** (CENTRE_W - 1))) return {1'b1, {(CENTRE_W - 1) {1'b0}}};
    return CENTRE_W'(scaled);
  endfunction

  always_comb begin
    root_centre.re = root_sat(bprod_re1[0]);
    root_centre.im = root_sat(bprod_im1[0]);
    root_base.re   = box_base(root_centre.re, entry[1].level[0].mod, 1'b1);
    root_base.im   = box_base(root_centre.im, entry[1].level[0].mod, 1'b1);
    for (int t = 0; t < LEVELS; t++) begin
      for (int s = 0; s < LEVELS; s++) begin
        qprod[t][s] = '0;
        if (s < t) begin
          qprod[t][s].re_re = QPROD_W'(entry[1].coupling[level_pair(t, s)].re) *
              QPROD_W'(grid_re1[s]);
          qprod[t][s].im_im = QPROD_W'(entry[1].coupling[level_pair(t, s)].im) *
              QPROD_W'(grid_im1[s]);
          qprod[t][s].re_im = QPROD_W'(entry[1].coupling[level_pair(t, s)].re) *
              QPROD_W'(grid_im1[s]);
          qprod[t][s].im_re = QPROD_W'(entry[1].coupling[level_pair(t, s)].im) *
              QPROD_W'(grid_re1[s]);
        end
      end
    end
  end

  centre_t                             root_centre2;
  point_t                              root_base2;
  qprod_set_t [LEVELS-1:0][LEVELS-1:0] qprod2;
  bprod_t     [LEVELS-1:0]             bprod_re2;
  bprod_t     [LEVELS-1:0]             bprod_im2;

  always_ff @(posedge clk) begin
    root_centre2 <= root_centre;
    root_base2   <= root_base;
    qprod2       <= qprod;
    bprod_re2    <= bprod_re1;
    bprod_im2    <= bprod_im1;
  end

  // centres of the lower levels before any point is chosen
  function automatic logic signed [ACC_W-1:0] q_sat(qterm_t value);
    qterm_t scaled;
    scaled = value >>> GRID_FRAC;
    if (scaled > QTERM_W'(2 ** (QSUM_W - 1) - 1)) return ACC_W'(2 ** (QSUM_W - 1) - 1);
    if (scaled < -QTERM_W'(2 ** (QSUM_W - 1))) return -ACC_W'(2 ** (QSUM_W - 1));
    return ACC_W'(scaled);
  endfunction

  qterm_t [LEVELS-1:0] qsum_re;
  qterm_t [LEVELS-1:0] qsum_im;
  acc_t   [LEVELS-1:0] root_acc;

  always_comb begin
    for (int t = 0; t < LEVELS; t++) begin
      qsum_re[t] = QTERM_W'(bprod_re2[t]) <<< 2;
      qsum_im[t] = QTERM_W'(bprod_im2[t]) <<< 2;
      for (int s = 0; s < t; s++) begin
        qsum_re[t] += QTERM_W'(qprod2[t][s].re_re) - QTERM_W'(qprod2[t][s].im_im);
        qsum_im[t] += QTERM_W'(qprod2[t][s].re_im) + QTERM_W'(qprod2[t][s].im_re);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < LEVELS; t++) begin
      root_acc[t].re <= q_sat(qsum_re[t]);
      root_acc[t].im <= q_sat(qsum_im[t]);
    end
  end

  // tree levels, level l searching layer layers - 1 - l
  logic    [LEVELS:0]                level_valid;
  logic    [LEVELS:0][SURVIVORS-1:0] level_surv;
  metric_t [LEVELS:0][SURVIVORS-1:0] level_metric;
  path_t   [LEVELS:0][SURVIVORS-1:0] level_path;

  always_comb begin
    level_valid[0]          = valid_q[FRONT];
    level_surv[0]           = '0;
    level_surv[0][0]        = 1'b1;
    level_metric[0]         = '0;
    level_path[0]           = '0;
    level_path[0][0].centre = root_centre2;
    level_path[0][0].base   = root_base2;
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN = FRONT + LEVEL_LAT * l;
    localparam int unsigned PARENTS = (l == 0) ? 1 : SURVIVORS;

    coupling_t [LEVELS-1:0] coupling;
    mod_e                   next_mod;

    always_comb begin
      coupling = '0;
      for (int t = l + 1; t < LEVELS; t++) begin
        coupling[t] = entry[IN].coupling[level_pair(t, l)];
      end
    end

    if (l + 1 < LEVELS) begin : g_next
      assign next_mod = entry[IN+2].level[l+1].mod;
    end else begin : g_last
      assign next_mod = MOD_QPSK;
    end

    olm_kbest_level #(
        .LEVELS(LEVELS),
        .LEVEL (l)
    ) u_level (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (level_valid[l]),
        .parent_valid (level_surv[l][PARENTS-1:0]),
        .parent_metric(level_metric[l][PARENTS-1:0]),
        .parent_path  (level_path[l][PARENTS-1:0]),
        .mod          (entry[IN].level[l].mod),
        .coupling     (coupling),
        .active       (entry[IN+1].level[l].active),
        .alpha        (entry[IN+1].level[l].alpha),
        .rho          (entry[IN+1].level[l].rho),
        .root_acc     (root_acc),
        .next_mod     (next_mod),
        .out_valid    (level_valid[l+1]),
        .surv_valid   (level_surv[l+1]),
        .surv_metric  (level_metric[l+1]),
        .surv_path    (level_path[l+1])
    );
  end

  // levels missing below four keep the latency
  logic                    llr_valid;
  logic    [SURVIVORS-1:0] llr_surv;
  metric_t [SURVIVORS-1:0] llr_metric;
  path_t   [SURVIVORS-1:0] llr_path;

  if (PAD == 0) begin : g_no_pad
    assign llr_valid  = level_valid[LEVELS];
    assign llr_surv   = level_surv[LEVELS];
    assign llr_metric = level_metric[LEVELS];
    assign llr_path   = level_path[LEVELS];
  end else begin : g_pad
    logic    [PAD-1:0]                pad_valid;
    logic    [PAD-1:0][SURVIVORS-1:0] pad_surv;
    metric_t [PAD-1:0][SURVIVORS-1:0] pad_metric;
    path_t   [PAD-1:0][SURVIVORS-1:0] pad_path;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_valid <= '0;
      end else begin
        pad_valid[0] <= level_valid[LEVELS];
        for (int i = 1; i < PAD; i++) begin
          pad_valid[i] <= pad_valid[i-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      pad_surv[0]   <= level_surv[LEVELS];
      pad_metric[0] <= level_metric[LEVELS];
      pad_path[0]   <= level_path[LEVELS];
      for (int i = 1; i < PAD; i++) begin
        pad_surv[i]   <= pad_surv[i-1];
        pad_metric[i] <= pad_metric[i-1];
        pad_path[i]   <= pad_path[i-1];
      end
    end

    assign llr_valid  = pad_valid[PAD-1];
    assign llr_surv   = pad_surv[PAD-1];
    assign llr_metric = pad_metric[PAD-1];
    assign llr_path   = pad_path[PAD-1];
  end

  // modulation orders and layer count carried to the LLR stage
  mod_e [LEVELS-1:0]               mod_in;
  mod_e [   DEPTH:1][  LEVELS-1:0] mod_q;
  logic [   DEPTH:1][LAYERS_W-1:0] layers_q;

  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      mod_in[l] = entry[0].level[l].mod;
    end
  end

  always_ff @(posedge clk) begin
    mod_q[1]    <= mod_in;
    layers_q[1] <= entry[0].layers;
    for (int c = 2; c <= DEPTH; c++) begin
      mod_q[c]    <= mod_q[c-1];
      layers_q[c] <= layers_q[c-1];
    end
  end

  olm_kbest_llr #(
      .LEVELS(LEVELS),
      .OUT_W (SZ.ul_out_w)
  ) u_llr (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (llr_valid),
      .surv_valid (llr_surv),
      .surv_metric(llr_metric),
      .surv_path  (llr_path),
      .mod        (mod_q[LLR_IN]),
      .layers     (layers_q[LLR_IN]),
      .llr_clip   (llr_clip),
      .out_valid  (out_valid),
      .out_llr    (out_llr)
  );

`ifndef SYNTHESIS
  a_spaced_input :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  a_spaced_record :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |=> !rec_valid);

  // No entry is written while a subcarrier in the pipeline reads it in a later cycle. The
  // subcarrier in its last reading cycle still sees the old entry, because the write lands at
  // the end of the cycle.
  logic entry_busy;

  always_comb begin
    entry_busy = 1'b0;
    for (int c = 0; c < LAST_READ; c++) begin
      entry_busy |= valid_q[c] && (index_q[c] == wr_index);
    end
  end

  a_queue_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !entry_busy);

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_q[DEPTH]);
`endif

endmodule
