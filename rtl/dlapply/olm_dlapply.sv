module olm_dlapply
  import olm_pkg::*;
  import olm_apply_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // the assertions sample the asynchronous resets in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    input logic out_rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // tagged layer beats and counted SRS groups
    input logic                    dl_valid,
    input olm_cfg#(CFG)::dl_beat_t dl_beat,
    input logic                    srs_valid,
    input srs_acc_t                srs,

    // downlink bank
    output logic                   acc_valid,
    output srs_acc_t               acc,
    output logic                   occ_valid,
    output dl_occ_t                occ,
    input  logic                   occ_rsp_valid,
    input  dl_occ_rsp_t            occ_rsp,
    input  logic                   pf_row_valid,
    input  olm_cfg#(CFG)::pf_row_t pf_row,

    // precoded antennas
    output logic                     m_dl_ant_tvalid,
    input  logic                     m_dl_ant_tready,
    output olm_cfg#(CFG)::ant_beat_t m_dl_ant_tdata,
    output dl_ant_user_t             m_dl_ant_tuser,
    output logic                     m_dl_ant_tlast,

    output olm_cfg#(CFG)::dlap_evt_t evt
);

  localparam sizes_t SZ = olm_sizes(CFG);
  localparam int unsigned NL = SZ.num_layer;
  localparam int unsigned NA = SZ.ant_per_beat;
  localparam int unsigned NUM_BUF = 2;
  localparam int unsigned NUM_HALF = BEATS_PER_SC;
  localparam int unsigned PROD_W = 2 * SZ.sample_w + 1;
  localparam int unsigned SUM_W = PROD_W + $clog2(NL);
  localparam int unsigned SAT_W = SZ.dl_sat_count_w;
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SHIFT_W = 6;

  // at most one beat every two cycles is in the input delay
  localparam int unsigned IN_DEPTH = 1 << $clog2(DL_IN_DELAY / 2 + 1);

  typedef olm_cfg#(CFG)::ant_beat_t ant_beat_t;
  typedef olm_cfg#(CFG)::dl_beat_t dl_beat_t;
  typedef olm_cfg#(CFG)::dl_side_row_t side_row_t;

  // pipeline stages of half 0, counted from the cycle a beat is presented
  localparam int unsigned CMUL_LAT = 4;
  localparam int unsigned TREE_LAT = ($clog2(NL) + 1) / 2;
  localparam int unsigned SCALE_LAT = 3;
  localparam int unsigned STAGE_ACC = 1 + CMUL_LAT + TREE_LAT;
  localparam int unsigned STAGE_OUT = STAGE_ACC + SCALE_LAT;
  localparam int unsigned STAGE_WRITE = STAGE_OUT + NUM_HALF;

  // antennas per copy of the scale and shift
  localparam int unsigned COPY_ANT = (NA < 8) ? NA : 8;
  localparam int unsigned NUM_COPY = NA / COPY_ANT;

  if (SZ.num_ant != BEATS_PER_SC * NA) begin : g_beat_check
    $error("olm_dlapply: num_ant must be two beats of ant_per_beat antennas");
  end

  // the occurrence goes to the bank one cycle after its first beat
  if (1 + DL_FETCH_LAT + NL >= DL_IN_DELAY) begin : g_delay_check
    $error("olm_dlapply: the rows of a fetch must be in before its first beat leaves the delay");
  end

  if (NA % COPY_ANT != 0) begin : g_copy_check
    $error("olm_dlapply: ant_per_beat must be a power of two");
  end

  if (CFG.out_fifo_depth < 4 || (CFG.out_fifo_depth & (CFG.out_fifo_depth - 1)) != 0) begin : g_fifo_check
    $error("olm_dlapply: out_fifo_depth must be a power of two of at least 4");
  end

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

  // sideband of a weight buffer as the unit keeps it
  typedef struct packed {
    logic [SCALE_W-1:0] scale;
    logic [SHIFT_W-1:0] shift;
    logic               pivot;
  } buf_side_t;

  // sideband of an occurrence, carried with its beats
  typedef struct packed {
    buf_side_t   weights;
    dl_ver_out_t ver;
  } side_t;

  // a layer beat in the input delay, with the outcome known at its first beat
  typedef struct packed {
    logic     start;
    logic     fetch;
    logic     sel;
    dl_beat_t beat;
  } held_t;

  typedef struct packed {
    logic         last;
    dl_ant_user_t user;
    ant_beat_t    data;
  } beat_t;

  // occurrences and switch events at the input
  logic in_start;
  logic in_fetch;
  logic fetch_sel;
  logic fill_sel;

  olm_dlapply_occ u_occ (
      .clk      (clk),
      .rst_n    (rst_n),
      .dl_valid (dl_valid),
      .tag      (dl_beat.tag),
      .srs_valid(srs_valid),
      .srs      (srs),
      .start    (in_start),
      .fetch    (in_fetch),
      .fetch_sel(fetch_sel),
      .fill_sel (fill_sel),
      .acc_valid(acc_valid),
      .acc      (acc),
      .occ_valid(occ_valid),
      .occ      (occ)
  );

  // fixed input delay
  held_t   in_held;
  held_t   held;
  logic    held_valid;
  // group and first flag of a held beat were used at the input
  /* verilator lint_off UNUSEDSIGNAL */
  dl_tag_t tag;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    in_held       = '0;
    in_held.start = in_start;
    in_held.fetch = in_fetch;
    in_held.sel   = fetch_sel;
    in_held.beat  = dl_beat;
  end

  olm_dlapply_delay #(
      .T    (held_t),
      .DELAY(DL_IN_DELAY),
      .DEPTH(IN_DEPTH)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dl_valid),
      .in_data  (in_held),
      .out_valid(held_valid),
      .out_data (held)
  );

  assign tag = held.beat.tag;

  // weight buffers, filled after every fetching first beat
  // only scale, shift and pivot flag of the downlink sideband row are kept
  /* verilator lint_off UNUSEDSIGNAL */
  side_row_t side_row;
  /* verilator lint_on UNUSEDSIGNAL */
  buf_side_t side_in;

  assign side_row      = side_row_t'(pf_row.data);
  assign side_in.scale = side_row.grp.scale;
  assign side_in.shift = side_row.grp.shift;
  assign side_in.pivot = side_row.grp.pivot_flag;

  lane_t                     lane_q     [1:STAGE_OUT];
  logic                      fetch_sent;
  logic                      row_we;
  ant_beat_t   [     NL-1:0] rd_weight;
  logic        [NUM_BUF-1:0] buf_hit;
  dl_ver_out_t [NUM_BUF-1:0] buf_ver;
  buf_side_t   [NUM_BUF-1:0] buf_side;

  assign fetch_sent = occ_valid && occ.fetch;

  olm_dlapply_wbuf #(
      .CFG   (CFG),
      .side_t(buf_side_t)
  ) u_wbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_sent   (fetch_sent),
      .fill_sel     (fill_sel),
      .occ_rsp_valid(occ_rsp_valid),
      .occ_rsp      (occ_rsp),
      .pf_row_valid (pf_row_valid),
      .pf_row       (pf_row),
      .side_in      (side_in),
      .row_we       (row_we),
      .rd_sel       (lane_q[1].sel),
      .rd_half      (lane_q[1].half),
      .rd_weight    (rd_weight),
      .hit          (buf_hit),
      .ver          (buf_ver),
      .side         (buf_side)
  );

  // occurrence outcome as its first beat leaves the delay
  logic  start;
  mode_e start_mode;
  mode_e beat_mode;
  logic  beat_sel;
  side_t beat_side;
  logic  cur_sel;
  mode_e cur_mode;
  side_t cur_side;
  logic  start_missing;

  assign start = held_valid && held.start;

  always_comb begin
    if (tag.layers == '0) begin
      start_mode = MODE_ZERO;
    end else if (held.fetch && buf_hit[held.sel]) begin
      start_mode = MODE_USE;
    end else begin
      start_mode = MODE_MISSING;
    end
  end

  assign beat_mode         = start ? start_mode : cur_mode;
  assign beat_sel          = start ? held.sel : cur_sel;
  assign beat_side.weights = start ? buf_side[held.sel] : cur_side.weights;
  assign beat_side.ver     = start ? buf_ver[held.sel] : cur_side.ver;
  assign start_missing     = start && (start_mode == MODE_MISSING);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_sel  <= 1'b0;
      cur_mode <= MODE_MISSING;
    end else if (start) begin
      cur_sel  <= beat_sel;
      cur_mode <= beat_mode;
    end
  end

  // The sideband is taken at the first beat and travels with every beat of the occurrence,
  // because a later fetch can refill the buffer while the last beats are still in the pipeline.
  always_ff @(posedge clk) begin
    if (start) begin
      cur_side <= beat_side;
    end
  end

  // lane markers, half 0 then half 1 of each layer beat
  lane_t                       lane_in;
  side_t                       side_q  [1:STAGE_OUT];
  olm_cfg #(CFG)::layer_beat_t layer_q;

  always_comb begin
    lane_in = '0;
    if (held_valid) begin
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
    if (held_valid) begin
      layer_q   <= held.beat.data;
      side_q[1] <= beat_side;
    end
    for (int i = 2; i <= STAGE_OUT; i++) begin
      side_q[i] <= side_q[i-1];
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
  ant_beat_t                             scaled;
  logic      [      NA-1:0]              scaled_sat;

  // Scale and shift are registered one stage ahead in one copy per 8 antennas, so that each
  // multiplier stage starts from a nearby flop. The keep attribute on each copy stops synthesis
  // from merging the copies back into one.
  logic      [NUM_COPY-1:0][SCALE_W-1:0] copy_scale;
  logic      [NUM_COPY-1:0][SHIFT_W-1:0] copy_shift;
  logic      [      NA-1:0][SCALE_W-1:0] acc_scale;
  logic      [      NA-1:0][SHIFT_W-1:0] acc_shift;

  for (genvar c = 0; c < NUM_COPY; c++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      copy_scale[c] <= side_q[STAGE_ACC-1].weights.scale;
      copy_shift[c] <= side_q[STAGE_ACC-1].weights.shift;
    end
  end

  for (genvar a = 0; a < NA; a++) begin : g_ant
    assign acc_scale[a] = copy_scale[a/COPY_ANT];
    assign acc_shift[a] = copy_shift[a/COPY_ANT];
  end

  olm_apply_scale #(
      .CFG (CFG),
      .IN_W(SUM_W),
      .N   (NA)
  ) u_scale (
      .clk     (clk),
      .acc_re  (acc_re),
      .acc_im  (acc_im),
      .scale   (acc_scale),
      .shift   (acc_shift),
      .out_data(scaled),
      .out_sat (scaled_sat)
  );

  // output beats
  // the buffer select of a lane is used only at the weight read
  /* verilator lint_off UNUSEDSIGNAL */
  lane_t                       out_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  dl_ant_user_t                out_user;
  logic         [   SAT_W-1:0] sat_count;
  beat_t                       out_beat;
  beat_t        [NUM_HALF-1:0] entry_q;
  logic                        entry_valid_q;

  assign out_lane = lane_q[STAGE_OUT];

  olm_apply_tag #(
      .user_t   (dl_ant_user_t),
      .version_t(dl_ver_out_t),
      .N        (NA)
  ) u_tag (
      .mode     (out_lane.mode),
      .slot     (out_lane.slot),
      .symbol   (out_lane.symbol),
      .subc     (out_lane.subc),
      .pivot    (side_q[STAGE_OUT].weights.pivot),
      .ver      (side_q[STAGE_OUT].ver),
      .sat      (scaled_sat),
      .user     (out_user),
      .sat_count(sat_count)
  );

  always_comb begin
    out_beat           = '0;
    out_beat.last      = out_lane.last && out_lane.half;
    out_beat.user      = out_user;
    out_beat.user.half = out_lane.half;
    if (out_lane.mode == MODE_USE) begin
      out_beat.data = scaled;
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
      evt.missing     <= start_missing;
      evt.sat_count   <= out_lane.valid ? sat_count : '0;
      evt.fifo_drop   <= fifo_drop;
      evt.drop_slot   <= fifo_drop ? entry_q[1].user.slot : '0;
      evt.drop_symbol <= fifo_drop ? entry_q[1].user.symbol : '0;
      evt.drop_subc   <= fifo_drop ? entry_q[1].user.subc : '0;
    end
  end

`ifndef SYNTHESIS
  // shadow of the accepted beats, independent of the delay and the lane markers
  localparam int unsigned STAGE_TOTAL = DL_IN_DELAY + STAGE_WRITE;

  logic [STAGE_TOTAL-1:0] shadow_valid;
  logic [       SC_W-1:0] shadow_subc  [STAGE_TOTAL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= {shadow_valid[STAGE_TOTAL-2:0], dl_valid};
    end
  end

  logic [SC_W-1:0] lane_subc_q;

  always_ff @(posedge clk) begin
    lane_subc_q    <= lane_q[1].subc;
    shadow_subc[0] <= dl_beat.tag.subc;
    for (int i = 1; i < STAGE_TOTAL; i++) begin
      shadow_subc[i] <= shadow_subc[i-1];
    end
  end

  a_beat_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dl_valid |=> !dl_valid);

  a_one_entry_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid_q == shadow_valid[STAGE_TOTAL-1]);

  a_constant_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid_q |-> (entry_q[0].user.subc == shadow_subc[STAGE_TOTAL-1]) &&
      (entry_q[1].user.subc == shadow_subc[STAGE_TOTAL-1]) &&
      !entry_q[0].user.half && entry_q[1].user.half);

  a_delay_exit :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid == shadow_valid[DL_IN_DELAY-1]);

  a_two_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_q[1].valid && !lane_q[1].half |=> lane_q[1].valid && lane_q[1].half &&
      (lane_q[1].subc == lane_subc_q));

  // every occurrence is answered, and rows carry the group of their fetch
  logic [GROUP_W-1:0] fetch_group;

  always_ff @(posedge clk) begin
    if (occ_valid && occ.fetch) begin
      fetch_group <= occ.group;
    end
  end

  a_occ_answered :
  assert property (@(posedge clk) disable iff (!rst_n) occ_valid |-> ##DL_OCC_RSP_LAT occ_rsp_valid);

  a_rsp_only_occ :
  assert property (@(posedge clk) disable iff (!rst_n) occ_rsp_valid |-> $past(
      occ_valid, DL_OCC_RSP_LAT
  ));

  a_row_group :
  assert property (@(posedge clk) disable iff (!rst_n) pf_row_valid |-> pf_row.group == fetch_group);

  // Every fetch is numbered, and each beat carries the number of its occurrence's fetch through
  // the delay, so that a weight read can be checked against the fetch that wrote its buffer.
  int unsigned fetch_count;
  int unsigned occ_fetch;
  int unsigned beat_fetch;
  int unsigned shadow_fetch[DL_IN_DELAY];
  int unsigned held_fetch;
  int unsigned lane_fetch;
  int unsigned written_fetch[NUM_BUF];

  assign beat_fetch = in_start ? (in_fetch ? fetch_count + 1 : 0) : occ_fetch;
  assign held_fetch = shadow_fetch[DL_IN_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_count <= 0;
      occ_fetch   <= 0;
      for (int i = 0; i < DL_IN_DELAY; i++) begin
        shadow_fetch[i] <= 0;
      end
      lane_fetch <= 0;
      for (int b = 0; b < NUM_BUF; b++) begin
        written_fetch[b] <= 0;
      end
    end else begin
      if (in_fetch) begin
        fetch_count <= fetch_count + 1;
      end
      if (dl_valid) begin
        occ_fetch <= beat_fetch;
      end
      shadow_fetch[0] <= beat_fetch;
      for (int i = 1; i < DL_IN_DELAY; i++) begin
        shadow_fetch[i] <= shadow_fetch[i-1];
      end
      if (held_valid) begin
        lane_fetch <= held_fetch;
      end
      if (row_we) begin
        written_fetch[fill_sel] <= fetch_count;
      end
    end
  end

  // a used beat reads rows of its own fetch only, in both halves
  a_weights_of_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_q[1].valid && (lane_q[1].mode == MODE_USE) |->
      (lane_fetch != 0) && (written_fetch[lane_q[1].sel] == lane_fetch));

  a_used_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && (start_mode == MODE_USE) |-> (held_fetch != 0));

  // halves at the output handshake
  logic              m_accept;
  logic              half1_due;
  logic              offered_stale;
  logic [SLOT_W-1:0] half0_slot;
  logic [ SYM_W-1:0] half0_symbol;
  logic [  SC_W-1:0] half0_subc;

  assign m_accept = m_dl_ant_tvalid && m_dl_ant_tready;

  // A beat offered through a datapath reset may be a half whose partner was lost with the FIFO,
  // so it is exempt from the order check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half1_due     <= 1'b0;
      offered_stale <= 1'b1;
    end else begin
      offered_stale <= offered_stale && m_dl_ant_tvalid && !m_accept;
      if (m_accept) begin
        half1_due <= !m_beat.user.half && !offered_stale;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_accept) begin
      half0_slot   <= m_beat.user.slot;
      half0_symbol <= m_beat.user.symbol;
      half0_subc   <= m_beat.user.subc;
    end
  end

  a_half1_follows_half0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_accept && half1_due |-> m_beat.user.half && (m_beat.user.slot == half0_slot) &&
      (m_beat.user.symbol == half0_symbol) && (m_beat.user.subc == half0_subc));

  a_half0_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_accept && !half1_due && !offered_stale |-> !m_beat.user.half);
`endif

endmodule
