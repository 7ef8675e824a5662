module olm_inv_dp
  import olm_pkg::*;
  import olm_inv_pkg::*;
#(
    parameter  cfg_t       CFG = CFG_DEFAULT,
    localparam sizes_t     SZ  = olm_sizes(CFG),
    localparam inv_sizes_t Z   = olm_inv_sizes(CFG)
) (
    input logic           clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic           rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic [M_W-1:0] pivot_thr,

    // input rows
    input  logic                     in_valid,
    input  logic [        CTX_W-1:0] in_ctx,
    input  logic [      Z.row_w-1:0] in_row,
    input  logic [SZ.row_data_w-1:0] in_data,
    output logic                     in_written,
    output logic [        CTX_W-1:0] in_written_ctx,
    output logic [      Z.row_w-1:0] in_written_row,
    output logic                     r0_written,
    output logic [        CTX_W-1:0] r0_written_ctx,

    // job start and pivot flags
    input  logic              start_valid,
    input  logic [ CTX_W-1:0] start_ctx,
    output logic [Z.rows-1:0] flags      [CTX],

    // operations
    input logic                                    issue_valid,
    input logic                        [CTX_W-1:0] issue_ctx,
    input logic                        [CTX_W-1:0] issue_ctx_next,
    input olm_inv_cfg#(CFG)::prog_op_t             issue_op,

    // finished inverse rows
    output logic                                      out_valid,
    output logic                       [   CTX_W-1:0] out_ctx,
    output logic                       [Z.pair_w-1:0] out_pair,
    output olm_inv_cfg#(CFG)::cf_row_t                out_rows [2],

    // factors of the leading block, read when the group's output starts
    output olm_cfg#(CFG)::ldl_t             factors        [CTX],
    input  logic                            factor_read,
    input  logic                [CTX_W-1:0] factor_read_ctx
);

  localparam int unsigned ROWS = Z.rows;
  localparam int unsigned ROW_W = Z.row_w;
  localparam int unsigned PAIR_W = Z.pair_w;
  localparam int unsigned IN_W = SZ.row_mant_w;
  localparam int unsigned IN_ENTRY_W = SZ.row_cplx_w;
  localparam int unsigned CUT_W = $clog2(IN_W - M_W + 1);
  localparam int unsigned STAGES = 11;
  localparam int unsigned DEPTH = CTX;

  typedef olm_inv_cfg#(CFG)::cf_row_t cf_row_t;
  typedef olm_inv_cfg#(CFG)::prog_op_t prog_op_t;

  localparam int unsigned ROW_CF_W = ROWS * $bits(cf_t);
  localparam int unsigned KB = SZ.kbest_layers;
  localparam int unsigned LDL_COEFS = olm_cfg#(CFG)::LDL_COEFS;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    op_kind_e          kind;
    logic [ROW_W-1:0]  idx;
    logic [PAIR_W-1:0] pair;
    logic [1:0]        en;
    logic [1:0]        first;
    logic [1:0]        tap;
    logic              last;
    logic              src_in;
  } info_t;

  // decode
  info_t             issue_info;
  logic              issue_go;
  logic  [ROW_W-1:0] row_even;
  logic  [ROW_W-1:0] row_odd;
  logic              is_elim;
  logic              is_acc;

  assign row_even = ROW_W'({issue_op.pair, 1'b0});
  assign row_odd  = ROW_W'({issue_op.pair, 1'b1});
  assign is_elim  = issue_op.kind == OP_ELIM;
  assign is_acc   = issue_op.kind == OP_ACC;
  assign issue_go = issue_valid && (is_elim || is_acc);

  always_comb begin
    issue_info.ctx    = issue_ctx;
    issue_info.kind   = issue_op.kind;
    issue_info.idx    = issue_op.idx;
    issue_info.pair   = issue_op.pair;
    // with two layers the even row is always 0
    // verilator lint_off UNSIGNED
    issue_info.en[0]  = is_elim ? (row_even > issue_op.idx) : (row_even <= issue_op.idx);
    // verilator lint_on UNSIGNED
    issue_info.en[1]  = is_elim ? (row_odd > issue_op.idx) : (row_odd <= issue_op.idx);
    issue_info.first  = is_acc ? {issue_op.idx == row_odd, issue_op.idx == row_even} : 2'b00;
    issue_info.tap[0] = is_elim && (5'(row_even) == 5'(issue_op.idx) + 5'd1);
    issue_info.tap[1] = is_elim && (5'(row_odd) == 5'(issue_op.idx) + 5'd1);
    issue_info.last   = is_acc && (issue_op.idx == ROW_W'(ROWS - 1));
    issue_info.src_in = is_elim && (issue_op.idx == '0);
  end

  // input conversion, the length search in the first stage and the rounding in the second
  logic                            in1_valid;
  logic        [        CTX_W-1:0] in1_ctx;
  logic        [        ROW_W-1:0] in1_row;
  logic        [SZ.row_data_w-1:0] in1_data;
  logic        [              6:0] in1_length   [ROWS];
  logic                            in1_zero     [ROWS];
  logic                            in2_valid;
  logic        [        CTX_W-1:0] in2_ctx;
  logic        [        ROW_W-1:0] in2_row;
  cf_row_t                         in2_row_cf;
  logic        [       TNUM_W-1:0] in2_tnum;
  logic signed [       WEXP_W-1:0] in2_offset;
  thr_t                            in2_thr;
  logic        [          M_W-1:0] in2_diag_one;
  thr_t                            in2_floor;
  logic        [          M_W-1:0] thr_one;
  logic signed [         IN_W-1:0] diag;
  logic        [         IN_W-1:0] diag_one;
  logic        [              6:0] diag_length;
  logic        [        CUT_W-1:0] diag_cut;
  logic        [          M_W-1:0] in1_diag_one;
  logic        [        CUT_W-1:0] in1_diag_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in1_valid <= 1'b0;
      in2_valid <= 1'b0;
    end else begin
      in1_valid <= in_valid;
      in2_valid <= in1_valid;
    end
  end

  // c_j keeps the 24 leading bits of the diagonal mantissa
  assign thr_one = (pivot_thr == '0) ? M_W'(1) : pivot_thr;
  assign diag = in_data[IN_ENTRY_W*in_row+:IN_W];
  assign diag_one = (diag < 1) ? IN_W'(1) : unsigned'(diag);
  assign diag_length = bit_length(WIN_W'(diag_one));
  assign diag_cut = (diag_length > 7'(M_W)) ? CUT_W'(diag_length - 7'(M_W)) : '0;
  assign in2_thr = thr_norm(in2_tnum, in2_offset);
  assign in2_floor = thr_norm(TNUM_W'(in2_diag_one), in2_offset);

  always_ff @(posedge clk) begin
    in1_ctx      <= in_ctx;
    in1_row      <= in_row;
    in1_data     <= in_data;
    in1_diag_one <= M_W'(diag_one >> diag_cut);
    in1_diag_cut <= diag_cut;
    for (int k = 0; k < ROWS; k++) begin
      in1_length[k] <= cf_length(
          WIN_W'($signed(
              in_data[IN_ENTRY_W*k+:IN_W]
          )),
          WIN_W'($signed(
              in_data[IN_ENTRY_W*k+IN_W+:IN_W]))
      );
      in1_zero[k] <= in_data[IN_ENTRY_W*k+:IN_ENTRY_W] == '0;
    end
    in2_ctx      <= in1_ctx;
    in2_row      <= in1_row;
    in2_tnum     <= TNUM_W'(thr_one) * TNUM_W'(in1_diag_one);
    in2_offset   <= WEXP_W'(in1_diag_cut) - WEXP_W'(ROW_GUARD_W);
    in2_diag_one <= in1_diag_one;
    for (int k = 0; k < ROWS; k++) begin
      in2_row_cf[k] <= cf_apply(
          WIN_W'($signed(
              in1_data[IN_ENTRY_W*k+:IN_W]
          )),
          WIN_W'($signed(
              in1_data[IN_ENTRY_W*k+IN_W+:IN_W]
          )),
          cf_scale(
              -WEXP_W'(IN_W - 1), in1_length[k], in1_zero[k])
      );
    end
  end

  assign in_written     = in2_valid;
  assign in_written_ctx = in2_ctx;
  assign in_written_row = in2_row;

  // pivot flag thresholds and clamp floors, in two arrays to stay under the memory limit
  thr_t thr      [CTX][ROWS];
  thr_t thr_floor[CTX][ROWS];

  always_ff @(posedge clk) begin
    if (in2_valid) begin
      thr[in2_ctx][in2_row]       <= in2_thr;
      thr_floor[in2_ctx][in2_row] <= in2_floor;
    end
  end

  // row stores
  info_t   info      [1:STAGES];
  cf_row_t in_rdata  [    ROWS];
  cf_row_t work_rdata[    ROWS];
  cf_row_t z_rdata   [    ROWS];
  info_t   wb;
  logic    wb_valid;
  cf_row_t wb_rows   [       2];

  assign work_rdata[0] = '0;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic             in_re;
    logic             z_re;
    logic             z_we;
    logic [CTX_W-1:0] read_ctx;
    logic [CTX_W-1:0] write_ctx;

    // Every row keeps its own copy of the issuing context and of the write-back context, because
    // one net would reach the address of every row store. The keep attribute stops synthesis from
    // merging the copies.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ctx <= '0;
      end else begin
        read_ctx <= issue_ctx_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      write_ctx <= info[STAGES-1].ctx;
    end

    assign in_re = issue_go && issue_info.src_in &&
                   (r == 0 || (r / 2 == int'(issue_op.pair) && issue_info.en[r%2]));
    assign z_re  = issue_go && is_acc && r / 2 == int'(issue_op.pair) &&
                   issue_info.en[r%2] && !issue_info.first[r%2];
    assign z_we = wb_valid && wb.kind == OP_ACC && !wb.last && r / 2 == int'(wb.pair) && wb.en[r%2];

    olm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ROW_CF_W)
    ) u_in_ram (
        .clk  (clk),
        .we   (in2_valid && in2_row == ROW_W'(r)),
        .waddr(in2_ctx),
        .wdata(in2_row_cf),
        .re   (in_re),
        .raddr(read_ctx),
        .rdata(in_rdata[r])
    );

    olm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ROW_CF_W)
    ) u_z_ram (
        .clk  (clk),
        .we   (z_we),
        .waddr(write_ctx),
        .wdata(wb_rows[r%2]),
        .re   (z_re),
        .raddr(read_ctx),
        .rdata(z_rdata[r])
    );

    if (r > 0) begin : g_work
      logic work_re;
      logic work_we;

      assign work_re = issue_go && !issue_info.src_in &&
                       ((is_elim && (r == int'(issue_op.idx) ||
                                     (r / 2 == int'(issue_op.pair) && issue_info.en[r%2]))) ||
                        (is_acc && r == int'(issue_op.idx)));
      assign work_we = wb_valid && wb.kind == OP_ELIM && r / 2 == int'(wb.pair) && wb.en[r%2];

      olm_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(ROW_CF_W)
      ) u_work_ram (
          .clk  (clk),
          .we   (work_we),
          .waddr(write_ctx),
          .wdata(wb_rows[r%2]),
          .re   (work_re),
          .raddr(read_ctx),
          .rdata(work_rdata[r])
      );
    end
  end

  // operand selection
  logic        [STAGES:1]      valid;
  recip_t                      recips [CTX] [ROWS];
  cf_row_t                     raw_a  [  2];
  cf_row_t                     raw_b;
  cf_row_t                     op_a   [  2];
  cf_row_t                     op_b;
  cf_t                         src    [  2];
  // the operand delay lines are packed, so that synthesis does not take them for RAMs
  cf_row_t     [     1:0][2:0] a_pipe;
  cf_row_t     [     2:0]      b_pipe;
  cf_t                         src2   [  2];
  logic signed [ Q_W-1:0]      q2;
  recip_t                      recip1;
  logic signed [   M_W:0]      g_re2;
  logic signed [   M_W:0]      g_im2;
  cf_t                         coef   [  2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], issue_go};
    end
  end

  // kept, so that synthesis does not merge the write-back context into the copies of the rows
  (* keep *)
  always_ff @(posedge clk) begin
    info[1] <= issue_info;
    for (int s = 2; s <= STAGES; s++) begin
      info[s] <= info[s-1];
    end
  end

  always_comb begin
    logic [ROW_W-1:0] even;
    logic [ROW_W-1:0] odd;
    even = ROW_W'({info[1].pair, 1'b0});
    odd  = ROW_W'({info[1].pair, 1'b1});
    if (info[1].src_in) begin
      raw_b    = in_rdata[0];
      raw_a[0] = in_rdata[even];
      raw_a[1] = in_rdata[odd];
    end else if (info[1].kind == OP_ELIM) begin
      raw_b    = work_rdata[info[1].idx];
      raw_a[0] = work_rdata[even];
      raw_a[1] = work_rdata[odd];
    end else begin
      raw_b    = work_rdata[info[1].idx];
      raw_a[0] = z_rdata[even];
      raw_a[1] = z_rdata[odd];
    end

    for (int k = 0; k < ROWS; k++) begin
      if (info[1].kind == OP_ELIM) begin
        op_b[k]    = (k == int'(info[1].idx)) ? CF_ONE : raw_b[k];
        op_a[0][k] = (k == int'(info[1].idx)) ? CF_ZERO : raw_a[0][k];
        op_a[1][k] = (k == int'(info[1].idx)) ? CF_ZERO : raw_a[1][k];
      end else begin
        op_b[k]    = (k < int'(info[1].idx)) ? raw_b[k] : ((k == int'(info[1].idx)) ? CF_ONE : CF_ZERO);
        op_a[0][k] = info[1].first[0] ? CF_ZERO : raw_a[0][k];
        op_a[1][k] = info[1].first[1] ? CF_ZERO : raw_a[1][k];
      end
    end

    if (info[1].kind == OP_ELIM) begin
      src[0] = raw_a[0][info[1].idx];
      src[1] = raw_a[1][info[1].idx];
    end else begin
      src[0] = (info[1].idx == even) ? CF_ONE : raw_b[even];
      src[1] = (info[1].idx == odd) ? CF_ONE : raw_b[odd];
    end
  end

  always_ff @(posedge clk) begin
    a_pipe[0][0] <= op_a[0];
    a_pipe[1][0] <= op_a[1];
    b_pipe[0]    <= op_b;
    for (int s = 1; s < 3; s++) begin
      a_pipe[0][s] <= a_pipe[0][s-1];
      a_pipe[1][s] <= a_pipe[1][s-1];
      b_pipe[s]    <= b_pipe[s-1];
    end
    src2[0] <= src[0];
    src2[1] <= src[1];
  end

  // coefficients
  for (genvar u = 0; u < 2; u++) begin : g_coef
    olm_inv_coef u_coef (
        .clk (clk),
        .s   (src2[u]),
        .g_re(g_re2),
        .g_im(g_im2),
        .q   (q2),
        .zero(!info[2].en[u]),
        .c   (coef[u])
    );
  end

  // lanes
  for (genvar u = 0; u < 2; u++) begin : g_unit
    for (genvar k = 0; k < ROWS; k++) begin : g_lane
      olm_inv_lane u_lane (
          .clk(clk),
          .a  (a_pipe[u][2][k]),
          .c  (coef[u]),
          .b  (b_pipe[2][k]),
          .y  (wb_rows[u][k])
      );
    end
  end

  assign wb       = info[STAGES];
  assign wb_valid = valid[STAGES];

  // write-back of the coefficient of L_ij
  function automatic logic coef_write(input logic [ROW_W-1:0] i, input logic [ROW_W-1:0] j);
    return wb_valid && wb.kind == OP_ELIM && wb.idx == j && wb.pair == PAIR_W'(i >> 1)
        && wb.en[i[0]];
  endfunction

  // pivots
  logic                   tap_valid;
  cf_t                    tap_d;
  logic       [ROW_W-1:0] tap_row;
  logic                   flag_valid[2];
  logic                   flag      [2];
  logic       [CTX_W-1:0] flag_ctx  [2];
  logic       [ROW_W-1:0] flag_row  [2];
  logic                   r_valid   [2];
  recip_t                 r_value   [2];
  logic       [CTX_W-1:0] r_ctx     [2];
  logic       [ROW_W-1:0] r_row     [2];
  logic                   d_valid   [2];
  ldl_pivot_t             d_value   [2];
  logic       [CTX_W-1:0] d_ctx     [2];
  logic       [ROW_W-1:0] d_row     [2];

  assign tap_valid = wb_valid && wb.kind == OP_ELIM && (wb.tap != 2'b00);
  assign tap_row   = wb.idx + 1'b1;
  assign tap_d     = wb.tap[1] ? wb_rows[1][tap_row] : wb_rows[0][tap_row];

  olm_inv_pivot #(
      .CFG(CFG)
  ) u_pivot_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (tap_valid),
      .in_mant   (tap_d.re),
      .in_exp    (tap_d.e),
      .in_thr    (thr[wb.ctx][tap_row]),
      .in_floor  (thr_floor[wb.ctx][tap_row]),
      .in_ctx    (wb.ctx),
      .in_row    (tap_row),
      .flag_valid(flag_valid[0]),
      .flag      (flag[0]),
      .flag_ctx  (flag_ctx[0]),
      .flag_row  (flag_row[0]),
      .d_valid   (d_valid[0]),
      .d         (d_value[0]),
      .d_ctx     (d_ctx[0]),
      .d_row     (d_row[0]),
      .r_valid   (r_valid[0]),
      .r         (r_value[0]),
      .r_ctx     (r_ctx[0]),
      .r_row     (r_row[0])
  );

  // pivot 0 is taken from the input row, so the first step does not wait for a pass
  olm_inv_pivot #(
      .CFG(CFG)
  ) u_pivot_first (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in2_valid && in2_row == '0),
      .in_mant   (in2_row_cf[0].re),
      .in_exp    (in2_row_cf[0].e),
      .in_thr    (in2_thr),
      .in_floor  (in2_floor),
      .in_ctx    (in2_ctx),
      .in_row    (in2_row),
      .flag_valid(flag_valid[1]),
      .flag      (flag[1]),
      .flag_ctx  (flag_ctx[1]),
      .flag_row  (flag_row[1]),
      .d_valid   (d_valid[1]),
      .d         (d_value[1]),
      .d_ctx     (d_ctx[1]),
      .d_row     (d_row[1]),
      .r_valid   (r_valid[1]),
      .r         (r_value[1]),
      .r_ctx     (r_ctx[1]),
      .r_row     (r_row[1])
  );

  always_ff @(posedge clk) begin
    for (int u = 0; u < 2; u++) begin
      if (r_valid[u]) begin
        recips[r_ctx[u]][r_row[u]] <= r_value[u];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        flags[c] <= '0;
      end
    end else begin
      if (start_valid) begin
        flags[start_ctx] <= '0;
      end
      for (int u = 0; u < 2; u++) begin
        if (flag_valid[u] && flag[u]) begin
          flags[flag_ctx[u]][flag_row[u]] <= 1'b1;
        end
      end
    end
  end

  // a reciprocal is forwarded in the cycle it is written, because the five-slot column step
  // reads it then
  assign recip1 = (r_valid[0] && r_ctx[0] == info[1].ctx && r_row[0] == info[1].idx) ?
      r_value[0] : recips[info[1].ctx][info[1].idx];

  // elimination negates the whole product and accumulation its imaginary part (conjugate)
  always_ff @(posedge clk) begin
    q2    <= recip1.q;
    g_re2 <= (info[1].kind == OP_ELIM) ? -$signed({1'b0, recip1.g}) : $signed({1'b0, recip1.g});
    g_im2 <= -$signed({1'b0, recip1.g});
  end


  // Factors of the leading block: the clamped pivots, and each elimination coefficient as it is
  // written back into its working row. They are kept per context until the group's output starts,
  // which is after the last of them is written.
  always_ff @(posedge clk) begin
    for (int u = 0; u < 2; u++) begin
      for (int j = 0; j < KB; j++) begin
        if (d_valid[u] && d_row[u] == ROW_W'(j)) begin
          factors[d_ctx[u]].pivot[j] <= d_value[u];
        end
      end
    end
    for (int i = 1; i < KB; i++) begin
      for (int j = 0; j < i; j++) begin
        if (coef_write(ROW_W'(i), ROW_W'(j))) begin
          factors[wb.ctx].coef[i*(i-1)/2+j] <= '{
              exp: LDL_EXP_W'(wb_rows[i%2][j].e),
              im: wb_rows[i%2][j].im,
              re: wb_rows[i%2][j].re
          };
        end
      end
    end
  end

  assign r0_written     = r_valid[1];
  assign r0_written_ctx = r_ctx[1];

  // finished rows
  assign out_valid      = wb_valid && wb.kind == OP_ACC && wb.last;
  assign out_ctx        = wb.ctx;
  assign out_pair       = wb.pair;
  assign out_rows[0]    = wb_rows[0];
  assign out_rows[1]    = wb_rows[1];

  logic unused_wb;
  assign unused_wb = ^{wb.first, wb.src_in, wb.tap[0], tap_d.im};

`ifndef SYNTHESIS
  logic [       KB-1:0] pivot_seen[CTX];
  logic [LDL_COEFS-1:0] coef_seen [CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        pivot_seen[c] <= '0;
        coef_seen[c]  <= '0;
      end
    end else begin
      if (start_valid) begin
        pivot_seen[start_ctx] <= '0;
        coef_seen[start_ctx]  <= '0;
      end
      for (int u = 0; u < 2; u++) begin
        for (int j = 0; j < KB; j++) begin
          if (d_valid[u] && d_row[u] == ROW_W'(j)) begin
            pivot_seen[d_ctx[u]][j] <= 1'b1;
          end
        end
      end
      for (int i = 1; i < KB; i++) begin
        for (int j = 0; j < i; j++) begin
          if (coef_write(ROW_W'(i), ROW_W'(j))) begin
            coef_seen[wb.ctx][i*(i-1)/2+j] <= 1'b1;
          end
        end
      end
    end
  end

  a_factors_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    factor_read |-> &pivot_seen[factor_read_ctx] && &coef_seen[factor_read_ctx]);
  a_factor_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid |-> !(d_valid[0] && d_ctx[0] == start_ctx) && !(d_valid[1] && d_ctx[1] == start_ctx));

  for (genvar r = 0; r < ROWS; r++) begin : g_copy_check
    a_context_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_row[r].read_ctx == issue_ctx && g_row[r].write_ctx == wb.ctx);
  end
  a_tap_one :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> wb.tap != 2'b11);
  a_first_row :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid[1] |-> r_row[1] == '0);
  a_start_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid |-> !(flag_valid[0] && flag_ctx[0] == start_ctx));
  for (genvar u = 0; u < 2; u++) begin : g_check
    for (genvar k = 0; k < ROWS; k++) begin : g_lane
      a_normalized :
      assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb.en[u] |-> cf_normalized(
          wb_rows[u][k]
      ));
    end
  end
`endif

endmodule
