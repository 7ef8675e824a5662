module olm_kbest_first
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    parameter int unsigned LEVELS = 4,
    localparam int unsigned CANDIDATES = ROOT_POINTS
) (
    input logic clk,
    // the assertions sample the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // the points of the root box, with the enumeration and couplings of this level
    input logic                                              in_valid,
    input logic                            [ROOT_POINTS-1:0] parent_valid,
    input metric_t                         [ROOT_POINTS-1:0] parent_metric,
    input olm_kbest_types#(LEVELS)::path_t [ROOT_POINTS-1:0] parent_path,
    input logic                                              active,
    input logic                                              box_mode,
    input coupling_t                       [     LEVELS-1:0] coupling,

    // two cycles later
    input logic [ALPHA_W-1:0] alpha,
    input logic [  RHO_W-1:0] rho,

    // three cycles later
    input mod_e next_mod,

    output logic                                            out_valid,
    output logic                            [SURVIVORS-1:0] surv_valid,
    output metric_t                         [SURVIVORS-1:0] surv_metric,
    output olm_kbest_types#(LEVELS)::path_t [SURVIVORS-1:0] surv_path
);

  typedef olm_kbest_types#(LEVELS)::path_t path_t;

  localparam int unsigned PROD_W = COUPLING_W + COORD_W;
  localparam int unsigned DIFF_W = CENTRE_W + 2;
  localparam bit HAS_NEXT = (LEVELS > 2);
  localparam int unsigned NEXT = HAS_NEXT ? 2 : 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  typedef struct packed {
    prod_t re_x;
    prod_t im_x;
    prod_t re_y;
    prod_t im_y;
  } coupled_t;

  // Candidate n is root point n with its nearest point. With QPSK at the root only the four
  // points in box slots 0, 1, 6 and 7 exist, and candidate 4 p + j is child j of the 2 x 2 box
  // of the p-th of them instead.
  function automatic int unsigned box_parent(int unsigned n);
    int unsigned p;
    p = n / 4;
    return (p / 2) * ROOT_WIDTH + (p % 2);
  endfunction

  logic    [CANDIDATES-1:0] valid;
  metric_t [CANDIDATES-1:0] metric;
  path_t   [CANDIDATES-1:0] path;
  point_t  [CANDIDATES-1:0] point;
  diff_t   [CANDIDATES-1:0] diff_x;
  diff_t   [CANDIDATES-1:0] diff_y;

  always_comb begin
    for (int n = 0; n < CANDIDATES; n++) begin
      if (active && box_mode) begin
        valid[n]    = (n < 16) && parent_valid[box_parent(n)];
        metric[n]   = parent_metric[box_parent(n)];
        path[n]     = parent_path[box_parent(n)];
        point[n].re = path[n].base.re + coord_t'(2 * (n % 2));
        point[n].im = path[n].base.im + coord_t'(2 * ((n / 2) % 2));
      end else begin
        valid[n]  = parent_valid[n];
        metric[n] = parent_metric[n];
        path[n]   = parent_path[n];
        point[n]  = path[n].base;
      end
      diff_x[n] = (DIFF_W'(point[n].re) <<< GRID_FRAC) - DIFF_W'(path[n].centre.re);
      diff_y[n] = (DIFF_W'(point[n].im) <<< GRID_FRAC) - DIFF_W'(path[n].centre.im);
    end
  end

  logic                     stage1_valid;
  logic    [CANDIDATES-1:0] valid1;
  metric_t [CANDIDATES-1:0] metric1;
  path_t   [CANDIDATES-1:0] path1;
  point_t  [CANDIDATES-1:0] point1;
  diff_t   [CANDIDATES-1:0] diff_x1;
  diff_t   [CANDIDATES-1:0] diff_y1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    valid1  <= valid;
    metric1 <= metric;
    path1   <= path;
    point1  <= point;
    diff_x1 <= diff_x;
    diff_y1 <= diff_y;
  end

  // squares and coupling products
  logic     [CANDIDATES-1:0][  DIST_W-1:0] dist_x;
  logic     [CANDIDATES-1:0][  DIST_W-1:0] dist_y;
  logic     [CANDIDATES-1:0][ENERGY_W-1:0] energy_x;
  logic     [CANDIDATES-1:0][ENERGY_W-1:0] energy_y;
  coupled_t [CANDIDATES-1:0][  LEVELS-1:0] coupled;

  always_comb begin
    for (int n = 0; n < CANDIDATES; n++) begin
      for (int t = 0; t < LEVELS; t++) begin
        coupled[n][t] = '0;
      end
    end
    for (int n = 0; n < CANDIDATES; n++) begin
      logic signed [2*DIFF_W-1:0] square_x;
      logic signed [2*DIFF_W-1:0] square_y;
      square_x    = diff_x1[n] * diff_x1[n];
      square_y    = diff_y1[n] * diff_y1[n];
      dist_x[n]   = DIST_W'(square_x >>> 16);
      dist_y[n]   = DIST_W'(square_y >>> 16);
      energy_x[n] = energy(path1[n].centre.re);
      energy_y[n] = energy(path1[n].centre.im);
      for (int t = 2; t < LEVELS; t++) begin
        coupled[n][t].re_x = PROD_W'(coupling[t].re) * PROD_W'(point1[n].re);
        coupled[n][t].im_x = PROD_W'(coupling[t].im) * PROD_W'(point1[n].re);
        coupled[n][t].re_y = PROD_W'(coupling[t].re) * PROD_W'(point1[n].im);
        coupled[n][t].im_y = PROD_W'(coupling[t].im) * PROD_W'(point1[n].im);
      end
    end
  end

  logic                                    stage2_valid;
  logic     [CANDIDATES-1:0]               valid2;
  metric_t  [CANDIDATES-1:0]               metric2;
  path_t    [CANDIDATES-1:0]               path2;
  point_t   [CANDIDATES-1:0]               point2;
  logic     [CANDIDATES-1:0][  DIST_W-1:0] dist_x2;
  logic     [CANDIDATES-1:0][  DIST_W-1:0] dist_y2;
  logic     [CANDIDATES-1:0][ENERGY_W-1:0] energy_x2;
  logic     [CANDIDATES-1:0][ENERGY_W-1:0] energy_y2;
  coupled_t [CANDIDATES-1:0][  LEVELS-1:0] coupled2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    valid2    <= valid1;
    metric2   <= metric1;
    path2     <= path1;
    point2    <= point1;
    dist_x2   <= dist_x;
    dist_y2   <= dist_y;
    energy_x2 <= energy_x;
    energy_y2 <= energy_y;
    coupled2  <= coupled;
  end

  // distance and energy terms, centres of the later levels
  logic [CANDIDATES-1:0][TERM_W-1:0] term_x;
  logic [CANDIDATES-1:0][TERM_W-1:0] term_y;
  logic [CANDIDATES-1:0][TERM_W-1:0] energy_term_x;
  logic [CANDIDATES-1:0][TERM_W-1:0] energy_term_y;
  acc_t [CANDIDATES-1:0][LEVELS-1:0] acc;

  always_comb begin
    for (int n = 0; n < CANDIDATES; n++) begin
      term_x[n]        = active ? dist_term(alpha, dist_x2[n]) : '0;
      term_y[n]        = active ? dist_term(alpha, dist_y2[n]) : '0;
      energy_term_x[n] = active ? energy_term(rho, energy_x2[n]) : '0;
      energy_term_y[n] = active ? energy_term(rho, energy_y2[n]) : '0;
      for (int t = 0; t < LEVELS; t++) begin
        acc[n][t] = '0;
      end
      for (int t = 2; t < LEVELS; t++) begin
        acc[n][t].re = path2[n].acc[t].re - ACC_W'(coupled2[n][t].re_x) +
            ACC_W'(coupled2[n][t].im_y);
        acc[n][t].im = path2[n].acc[t].im - ACC_W'(coupled2[n][t].re_y) -
            ACC_W'(coupled2[n][t].im_x);
      end
    end
  end

  logic                                 stage3_valid;
  logic    [CANDIDATES-1:0]             valid3;
  metric_t [CANDIDATES-1:0]             metric3;
  path_t   [CANDIDATES-1:0]             path3;
  point_t  [CANDIDATES-1:0]             point3;
  logic    [CANDIDATES-1:0][TERM_W-1:0] term_x3;
  logic    [CANDIDATES-1:0][TERM_W-1:0] term_y3;
  logic    [CANDIDATES-1:0][TERM_W-1:0] energy_term_x3;
  logic    [CANDIDATES-1:0][TERM_W-1:0] energy_term_y3;
  acc_t    [CANDIDATES-1:0][LEVELS-1:0] acc3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    valid3         <= valid2;
    metric3        <= metric2;
    path3          <= path2;
    point3         <= point2;
    term_x3        <= term_x;
    term_y3        <= term_y;
    energy_term_x3 <= energy_term_x;
    energy_term_y3 <= energy_term_y;
    acc3           <= acc;
  end

  // partial metrics and the box of the next level
  metric_t [CANDIDATES-1:0] cand_metric;
  path_t   [CANDIDATES-1:0] cand_path;

  always_comb begin
    for (int n = 0; n < CANDIDATES; n++) begin
      cand_metric[n] =
          metric_sum(metric3[n], term_x3[n], term_y3[n], energy_term_x3[n], energy_term_y3[n]);
      cand_path[n] = path3[n];
      cand_path[n].point[1] = point3[n];
      cand_path[n].acc = acc3[n];
      cand_path[n].centre = '0;
      cand_path[n].base = '0;
      if (HAS_NEXT) begin
        cand_path[n].centre.re = centre_sat(acc3[n][NEXT].re);
        cand_path[n].centre.im = centre_sat(acc3[n][NEXT].im);
        cand_path[n].base.re   = box_base(cand_path[n].centre.re, next_mod, 2);
        cand_path[n].base.im   = box_base(cand_path[n].centre.im, next_mod, 2);
      end
    end
  end

  logic                     stage4_valid;
  logic    [CANDIDATES-1:0] valid4;
  metric_t [CANDIDATES-1:0] metric4;
  path_t   [CANDIDATES-1:0] path4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage4_valid <= 1'b0;
    end else begin
      stage4_valid <= stage3_valid;
    end
  end

  always_ff @(posedge clk) begin
    valid4  <= valid3;
    metric4 <= cand_metric;
    path4   <= cand_path;
  end

  // selection of the survivors
  olm_kbest_select #(
      .N        (CANDIDATES),
      .K        (SURVIVORS),
      .METRIC_W (METRIC_W),
      .payload_t(path_t)
  ) u_select (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (stage4_valid),
      .cand_valid  (valid4),
      .cand_metric (metric4),
      .cand_payload(path4),
      .out_valid   (out_valid),
      .surv_valid  (surv_valid),
      .surv_metric (surv_metric),
      .surv_payload(surv_path)
  );

`ifndef SYNTHESIS
  a_spaced_input :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  // the root box has at least four points, so the first level keeps four valid survivors
  a_four_survivors :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> &surv_valid[3:0]);
`endif

endmodule
