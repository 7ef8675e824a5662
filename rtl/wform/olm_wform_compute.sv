module olm_wform_compute
  import olm_pkg::*;
  import olm_wform_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam wform_sizes_t WZ = olm_wform_sizes(CFG),
    localparam int unsigned HROW_W = $clog2(SZ.h_rows_per_job),
    localparam int unsigned ROW_AW = WZ.row_aw,
    localparam int unsigned NUM_HALF = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                     load_wr_valid,
    input logic                     load_wr_half,
    input logic [       HROW_W-1:0] load_wr_row,
    input logic [SZ.ant_beat_w-1:0] load_wr_data,
    input logic                     ainv_wr_valid,
    input logic                     ainv_wr_half,
    input logic [       ROW_AW-1:0] ainv_wr_row,
    input logic [SZ.row_data_w-1:0] ainv_wr_data,

    input logic                                    group_ready,
    input logic                                    group_half,
    input logic                                    group_abuf,
    // the direction, layer count, reg_val and bexp are the only fields used
    // verilator lint_off UNUSEDSIGNAL
    input olm_cfg#(CFG)::wform_cmd_t               group_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic signed               [  EXP_W-1:0] rexp          [NUM_HALF][SZ.num_layer],
    input logic signed               [BOUND_W-1:0] bound         [NUM_HALF][SZ.num_layer],
    input logic                                    next_abuf,
    input logic                                    next_abuf_full,

    // a free result buffer
    input logic alloc_ready,
    input logic [RBUF_W-1:0] alloc_rbuf,

    output logic start,
    output logic run_last,
    output logic run_half,
    output logic run_abuf,

    // downlink row shift base of each result buffer
    output logic signed [BASE_W-1:0] dl_base[NUM_BUF],

    // operands of the multipliers, the A^-1 row and its selection one cycle ahead
    output logic                                              op_valid,
    output olm_wform_cfg#(CFG)::mac_tag_t                     op_tag,
    output logic                          [SZ.row_data_w-1:0] coef_row,
    output logic                          [     WZ.pairs-1:0] coef_pick[2][WZ.coef_groups],
    output logic                                              coef_conj[2][WZ.coef_groups],
    output logic                          [    WZ.hvec_w-1:0] h_even,
    output logic                          [    WZ.hvec_w-1:0] h_odd
);

  localparam int unsigned LANES = 4;
  localparam logic signed [BOUND_W-1:0] BOUND_MIN = {1'b1, {(BOUND_W - 1) {1'b0}}};
  localparam int unsigned HRAM_AW = 1 + WZ.step_w;
  localparam int unsigned HRAM_SLICES = SZ.ant_per_beat / WZ.slice_ant;

  localparam int unsigned HRAM_WORDS = NUM_HALF * WZ.steps_per_row;
  localparam int unsigned HRAM_BITS = HRAM_WORDS * WZ.slice_w;

  // A slice that the RAM wrapper would build from flops, but not at twice its depth, is declared
  // twice as deep, the depth of the register file macros. The upper half is never addressed.
  localparam int unsigned HRAM_DEPTH =
      (HRAM_BITS <= olm_ram_pkg::FLOP_BITS && 2 * HRAM_BITS > olm_ram_pkg::FLOP_BITS)
      ? 2 * HRAM_WORDS : HRAM_WORDS;
  localparam int unsigned HRAM_DEPTH_AW = $clog2(HRAM_DEPTH);
  localparam int unsigned ARAM_SLICES = SZ.num_layer / WZ.slice_cols;
  localparam int unsigned ARAM_SLICE_W = WZ.slice_cols * SZ.row_cplx_w;

  typedef olm_wform_cfg#(CFG)::row_tag_t row_tag_t;

  // compute sequence: 16 rows of eight steps
  logic                     run;
  logic     [   ROW_AW-1:0] run_row;
  logic     [WZ.step_w-1:0] run_step;
  row_tag_t                 run_tag;
  logic     [ LAYERS_W-1:0] run_layers;

  assign start = group_ready && alloc_ready && (!run || run_last);

  // next state of the sequence, shared by the state registers and their copies at the RAMs
  // and multipliers
  logic                 run_next;
  logic                 run_half_next;
  logic                 run_abuf_next;
  logic                 run_dir_next;
  logic                 run_last_next;
  logic [   ROW_AW-1:0] run_row_next;
  logic [WZ.step_w-1:0] run_step_next;
  logic [ LAYERS_W-1:0] run_layers_next;

  always_comb begin
    run_next        = run && !run_last;
    run_half_next   = run_half;
    run_abuf_next   = run_abuf;
    run_dir_next    = run_tag.dir;
    run_row_next    = run_row;
    run_step_next   = run_step;
    run_layers_next = run_layers;
    if (start) begin
      run_next        = 1'b1;
      run_half_next   = group_half;
      run_abuf_next   = group_abuf;
      run_dir_next    = group_cmd.dir;
      run_row_next    = '0;
      run_step_next   = '0;
      run_layers_next = group_cmd.layers;
    end else if (run) begin
      run_step_next = run_step + 1'b1;
      if (run_step == WZ.step_w'(WZ.steps_per_row - 1)) begin
        run_row_next = run_row + 1'b1;
      end
    end
  end

  assign run_last_next = run_next && run_row_next == ROW_AW'(SZ.num_layer - 1)
                      && run_step_next == WZ.step_w'(WZ.steps_per_row - 1);

  // These registers take the same next state as the read copies at the H RAMs, and the keep
  // attribute stops the synthesis from merging them into one copy, which would then drive both
  // its macros and the sequence logic.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run      <= 1'b0;
      run_half <= 1'b0;
      run_step <= '0;
    end else begin
      run      <= run_next;
      run_half <= run_half_next;
      run_step <= run_step_next;
    end
  end

  logic group_kbest;

  assign group_kbest = kbest_job(group_cmd.dir, group_cmd.det, group_cmd.layers, SZ.kbest_layers);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last   <= 1'b0;
      run_abuf   <= 1'b0;
      run_row    <= '0;
      run_layers <= '0;
      run_tag    <= '0;
    end else begin
      run_last   <= run_last_next;
      run_abuf   <= run_abuf_next;
      run_row    <= run_row_next;
      run_layers <= run_layers_next;
      if (start) begin
        run_tag.rbuf    <= alloc_rbuf;
        run_tag.dir     <= group_cmd.dir;
        run_tag.kbest   <= group_kbest;
        run_tag.reg_val <= group_cmd.reg_val;
        run_tag.bexp    <= group_cmd.bexp;
      end
    end
  end

  // downlink shift base of the group: the largest bound over the active rows, in a tree of
  // sixteen rows of which those past the last layer hold the minimum
  logic                      base_valid[        2];
  logic        [ RBUF_W-1:0] base_rbuf [        2];
  logic signed [  EXP_W-1:0] base_bexp [        2];
  logic signed [BOUND_W-1:0] row_bound [MAX_LAYER];
  logic signed [BOUND_W-1:0] base_bound[MAX_LAYER];
  logic signed [BOUND_W-1:0] base_lane [    LANES];
  logic signed [BOUND_W-1:0] base_max;

  function automatic logic signed [BOUND_W-1:0] larger(input logic signed [BOUND_W-1:0] a,
                                                       input logic signed [BOUND_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_valid[0] <= 1'b0;
      base_valid[1] <= 1'b0;
    end else begin
      base_valid[0] <= start;
      base_valid[1] <= base_valid[0];
    end
  end

  for (genvar k = 0; k < MAX_LAYER; k++) begin : g_row_bound
    if (k < SZ.num_layer) begin : g_used
      assign row_bound[k] = bound[group_abuf][k];
    end else begin : g_unused
      assign row_bound[k] = BOUND_MIN;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < MAX_LAYER; k++) begin
      base_bound[k] <= (LAYERS_W'(k) < group_cmd.layers) ? row_bound[k] : BOUND_MIN;
    end
    base_rbuf[0] <= alloc_rbuf;
    base_bexp[0] <= group_cmd.bexp;
    for (int j = 0; j < LANES; j++) begin
      base_lane[j] <= larger(
          larger(
              base_bound[LANES*j], base_bound[LANES*j+1]
          ),
          larger(
              base_bound[LANES*j+2], base_bound[LANES*j+3])
      );
    end
    base_rbuf[1] <= base_rbuf[0];
    base_bexp[1] <= base_bexp[0];
  end

  assign base_max = larger(larger(base_lane[0], base_lane[1]), larger(base_lane[2], base_lane[3]));

  // T = (B - 53 - bexp) >>> 1, and row k is shifted by T + 31 + bexp - rexp_k
  always_ff @(posedge clk) begin
    if (base_valid[1]) begin
      dl_base[base_rbuf[1]] <= ((BASE_W'(base_max) - BASE_W'(53) - BASE_W'(base_bexp[1])) >>> 1)
                             + BASE_W'(31) + BASE_W'(base_bexp[1]);
    end
  end

  // local copy of H, split by layer parity and antenna half
  logic [SZ.ant_beat_w-1:0] hram_wdata;
  logic [SZ.ant_beat_w-1:0] hram_rdata [2][BEATS_PER_SC];

  assign h_even = {hram_rdata[0][1], hram_rdata[0][0]};
  assign h_odd  = {hram_rdata[1][1], hram_rdata[1][0]};

  // Below 16 layers the steps past the last column pair multiply by zero, and their H words are
  // never loaded. They read the word of the last pair again, so that no unwritten word reaches
  // the multipliers, where a gate-level simulation cannot resolve an unknown times zero.
  logic [WZ.step_w-1:0] hram_step_next;

  assign hram_step_next = (32'(run_step_next) < WZ.pairs) ? run_step_next
                        : WZ.step_w'(WZ.pairs - 1);

  // The H writes land one cycle after the loader offers them. The last one still lands before
  // the first read of its half, which comes two cycles after load_done at the earliest.
  always_ff @(posedge clk) begin
    if (load_wr_valid) begin
      hram_wdata <= load_wr_data;
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_parity
    for (genvar h = 0; h < BEATS_PER_SC; h++) begin : g_half
      for (genvar c = 0; c < HRAM_SLICES; c++) begin : g_slice
        logic               hram_we;
        logic               hram_re;
        logic [HRAM_AW-1:0] hram_waddr;
        logic [HRAM_AW-1:0] hram_raddr;

        // Every slice has its own address registers, kept apart from the sequence state,
        // because one net would reach the address pins of all 96 macros. The keep attribute
        // stops the synthesis from merging the copies.
        (* keep *)
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hram_we <= 1'b0;
            hram_re <= 1'b0;
          end else begin
            hram_we <= load_wr_valid && load_wr_row[1:0] == {1'(l), 1'(h)};
            hram_re <= run_next;
          end
        end

        (* keep *)
        always_ff @(posedge clk) begin
          hram_waddr <= {load_wr_half, WZ.step_w'(load_wr_row >> 2)};
          hram_raddr <= {run_half_next, hram_step_next};
        end

        olm_ram_1r1w #(
            .DEPTH(HRAM_DEPTH),
            .WIDTH(WZ.slice_w)
        ) u_hram (
            .clk  (clk),
            .we   (hram_we),
            .waddr(HRAM_DEPTH_AW'(hram_waddr)),
            .wdata(hram_wdata[WZ.slice_w*c+:WZ.slice_w]),
            .re   (hram_re),
            .raddr(HRAM_DEPTH_AW'(hram_raddr)),
            .rdata(hram_rdata[l][h][WZ.slice_w*c+:WZ.slice_w])
        );
      end
    end
  end

  // A^-1 rows, read one cycle ahead of the H rows so that the coefficients can be registered
  logic              aram_read;
  logic [  ROW_AW:0] aram_read_addr;
  logic [ROW_AW-1:0] next_row;

  assign next_row = (run_step_next == WZ.step_w'(WZ.steps_per_row - 1)) ? run_row_next + 1'b1
                  : run_row_next;

  // Between groups row 0 of the next full A^-1 half is read in every cycle, so that the read
  // address is registered and still ready in the cycle in which the group starts.
  always_comb begin
    if (run_next && !run_last_next) begin
      aram_read      = 1'b1;
      aram_read_addr = {run_abuf_next, next_row};
    end else begin
      aram_read      = next_abuf_full;
      aram_read_addr = {next_abuf, ROW_AW'(0)};
    end
  end

  // Every slice of WZ.slice_cols columns has its own copy of the read and write registers, kept
  // apart because one net would reach the pins of all its macros. The writes land one cycle after
  // olm_inv offers them, long before their half can be read, which waits for the bound of its
  // last row.
  for (genvar c = 0; c < ARAM_SLICES; c++) begin : g_aram
    logic                    aram_we;
    logic                    aram_re;
    logic [        ROW_AW:0] aram_waddr;
    logic [        ROW_AW:0] aram_raddr;
    logic [ARAM_SLICE_W-1:0] aram_wdata;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aram_we    <= 1'b0;
        aram_re    <= 1'b0;
        aram_raddr <= '0;
      end else begin
        aram_we    <= ainv_wr_valid;
        aram_re    <= aram_read;
        aram_raddr <= aram_read_addr;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      aram_waddr <= {ainv_wr_half, ainv_wr_row};
      aram_wdata <= ainv_wr_data[ARAM_SLICE_W*c+:ARAM_SLICE_W];
    end

    olm_ram_1r1w #(
        .DEPTH(NUM_HALF * SZ.num_layer),
        .WIDTH(ARAM_SLICE_W)
    ) u_aram (
        .clk  (clk),
        .we   (aram_we),
        .waddr(aram_waddr),
        .wdata(aram_wdata),
        .re   (aram_re),
        .raddr(aram_raddr),
        .rdata(coef_row[ARAM_SLICE_W*c+:ARAM_SLICE_W])
    );
  end

  // coefficient selection, one copy per multiplier group. A column at or above the layer count
  // selects nothing, because its stored entry is stale.
  for (genvar l = 0; l < 2; l++) begin : g_pick
    for (genvar g = 0; g < WZ.coef_groups; g++) begin : g_group
      (* keep *)
      always_ff @(posedge clk) begin
        for (int s = 0; s < WZ.pairs; s++) begin
          coef_pick[l][g][s] <= run_step_next == WZ.step_w'(s)
                              && LAYERS_W'(2 * s + l) < run_layers_next;
        end
        coef_conj[l][g] <= run_dir_next;
      end
    end
  end

  // operands, one cycle after the reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= run;
    end
  end

  always_ff @(posedge clk) begin
    op_tag.row <= run_tag;
    op_tag.row.row <= run_row;
    op_tag.row.active <= LAYERS_W'(run_row) < run_layers;
    op_tag.row.rexp <= rexp[run_abuf][run_row];
    op_tag.row.diag <= coef_row[SZ.row_cplx_w*run_row+:SZ.row_mant_w];
    op_tag.first <= run_step == '0;
    op_tag.last <= run_step == WZ.step_w'(WZ.steps_per_row - 1);
  end

`ifndef SYNTHESIS
  // the sequencer's buffer accounting leaves a free result buffer for every group
  a_buffer_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_ready && (!run || run_last) |-> alloc_ready);
  a_run_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_last == (run && run_row == ROW_AW'(SZ.num_layer - 1)
              && run_step == WZ.step_w'(WZ.steps_per_row - 1)));
  for (genvar c = 0; c < ARAM_SLICES; c++) begin : g_aram_check
    a_aram_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      start |-> g_aram[c].aram_re && g_aram[c].aram_raddr == {group_abuf, ROW_AW'(0)});
    a_aram_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_aram[c].aram_we && g_aram[c].aram_re
      |-> g_aram[c].aram_waddr[ROW_AW] != g_aram[c].aram_raddr[ROW_AW]);
  end

  for (genvar l = 0; l < 2; l++) begin : g_hram_check
    for (genvar h = 0; h < BEATS_PER_SC; h++) begin : g_half
      for (genvar c = 0; c < HRAM_SLICES; c++) begin : g_slice
        a_hram_apart :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_parity[l].g_half[h].g_slice[c].hram_we && g_parity[l].g_half[h].g_slice[c].hram_re
          |-> g_parity[l].g_half[h].g_slice[c].hram_waddr[HRAM_AW-1]
              != g_parity[l].g_half[h].g_slice[c].hram_raddr[HRAM_AW-1]);

        a_hram_loaded :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_parity[l].g_half[h].g_slice[c].hram_re
          |-> 32'(g_parity[l].g_half[h].g_slice[c].hram_raddr[WZ.step_w-1:0]) < WZ.pairs);
      end
    end
  end
`endif

endmodule
