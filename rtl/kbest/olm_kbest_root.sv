module olm_kbest_root
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    parameter int unsigned LEVELS = 4
) (
    input logic clk,
    // the assertions sample the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // centre and box of the top position, with the couplings of the root in the same cycle
    input logic                   in_valid,
    input centre_t                centre,
    input point_t                 base,
    input mod_e                   mod,
    input coupling_t [LEVELS-1:0] coupling,

    // one cycle later, with the centres of the lower levels before any point is chosen
    input logic [ALPHA_W-1:0] alpha,
    input acc_t [ LEVELS-1:0] root_acc,

    // two cycles later, the enumeration of the first level
    input mod_e next_mod,
    input logic box_mode,

    output logic                                              out_valid,
    output logic                            [ROOT_POINTS-1:0] cand_valid,
    output metric_t                         [ROOT_POINTS-1:0] cand_metric,
    output olm_kbest_types#(LEVELS)::path_t [ROOT_POINTS-1:0] cand_path
);

  typedef olm_kbest_types#(LEVELS)::path_t path_t;

  localparam int unsigned SLOTS = ROOT_WIDTH;
  localparam int unsigned PROD_W = COUPLING_W + COORD_W;

  typedef logic signed [PROD_W-1:0] prod_t;

  typedef struct packed {
    prod_t [SLOTS-1:0] re_x;
    prod_t [SLOTS-1:0] im_x;
    prod_t [SLOTS-1:0] re_y;
    prod_t [SLOTS-1:0] im_y;
  } coupled_t;

  // box coordinates, distances and coupling products
  coord_t   [ SLOTS-1:0]             coord_x;
  coord_t   [ SLOTS-1:0]             coord_y;
  logic     [ SLOTS-1:0]             inside_x;
  logic     [ SLOTS-1:0]             inside_y;
  logic     [ SLOTS-1:0][DIST_W-1:0] dist_x;
  logic     [ SLOTS-1:0][DIST_W-1:0] dist_y;
  coupled_t [LEVELS-1:0]             coupled;

  always_comb begin
    coupled = '0;
    for (int s = 0; s < SLOTS; s++) begin
      coord_x[s]  = base.re + coord_t'(2 * s);
      coord_y[s]  = base.im + coord_t'(2 * s);
      inside_x[s] = int'(coord_x[s]) < (2 << mod);
      inside_y[s] = int'(coord_y[s]) < (2 << mod);
      dist_x[s]   = distance(coord_x[s], centre.re);
      dist_y[s]   = distance(coord_y[s], centre.im);
      for (int t = 1; t < LEVELS; t++) begin
        coupled[t].re_x[s] = PROD_W'(coupling[t].re) * PROD_W'(coord_x[s]);
        coupled[t].im_x[s] = PROD_W'(coupling[t].im) * PROD_W'(coord_x[s]);
        coupled[t].re_y[s] = PROD_W'(coupling[t].re) * PROD_W'(coord_y[s]);
        coupled[t].im_y[s] = PROD_W'(coupling[t].im) * PROD_W'(coord_y[s]);
      end
    end
  end

  logic                              stage1_valid;
  coord_t   [ SLOTS-1:0]             coord_x1;
  coord_t   [ SLOTS-1:0]             coord_y1;
  logic     [ SLOTS-1:0]             inside_x1;
  logic     [ SLOTS-1:0]             inside_y1;
  logic     [ SLOTS-1:0][DIST_W-1:0] dist_x1;
  logic     [ SLOTS-1:0][DIST_W-1:0] dist_y1;
  coupled_t [LEVELS-1:0]             coupled1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    coord_x1  <= coord_x;
    coord_y1  <= coord_y;
    inside_x1 <= inside_x;
    inside_y1 <= inside_y;
    dist_x1   <= dist_x;
    dist_y1   <= dist_y;
    coupled1  <= coupled;
  end

  // distance terms and the centres of the lower levels for every point of the box
  logic [      SLOTS-1:0][TERM_W-1:0] term_x;
  logic [      SLOTS-1:0][TERM_W-1:0] term_y;
  acc_t [ROOT_POINTS-1:0][LEVELS-1:0] acc;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      term_x[s] = dist_term(alpha, dist_x1[s]);
      term_y[s] = dist_term(alpha, dist_y1[s]);
    end
    for (int sy = 0; sy < SLOTS; sy++) begin
      for (int sx = 0; sx < SLOTS; sx++) begin
        acc[sy*SLOTS+sx][0] = '0;
        for (int t = 1; t < LEVELS; t++) begin
          acc[sy*SLOTS+sx][t].re = root_acc[t].re - ACC_W'(coupled1[t].re_x[sx]) +
              ACC_W'(coupled1[t].im_y[sy]);
          acc[sy*SLOTS+sx][t].im = root_acc[t].im - ACC_W'(coupled1[t].re_y[sy]) -
              ACC_W'(coupled1[t].im_x[sx]);
        end
      end
    end
  end

  logic                                 stage2_valid;
  coord_t [      SLOTS-1:0]             coord_x2;
  coord_t [      SLOTS-1:0]             coord_y2;
  logic   [      SLOTS-1:0]             inside_x2;
  logic   [      SLOTS-1:0]             inside_y2;
  logic   [      SLOTS-1:0][TERM_W-1:0] term_x2;
  logic   [      SLOTS-1:0][TERM_W-1:0] term_y2;
  acc_t   [ROOT_POINTS-1:0][LEVELS-1:0] acc2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    coord_x2  <= coord_x1;
    coord_y2  <= coord_y1;
    inside_x2 <= inside_x1;
    inside_y2 <= inside_y1;
    term_x2   <= term_x;
    term_y2   <= term_y;
    acc2      <= acc;
  end

  // partial metrics, and the centre and point or box of the first level for every point
  logic    [ROOT_POINTS-1:0] valid;
  metric_t [ROOT_POINTS-1:0] metric;
  path_t   [ROOT_POINTS-1:0] path;

  always_comb begin
    for (int sy = 0; sy < SLOTS; sy++) begin
      for (int sx = 0; sx < SLOTS; sx++) begin
        int n;
        n                 = sy * SLOTS + sx;
        valid[n]          = inside_x2[sx] && inside_y2[sy];
        metric[n]         = metric_sum('0, term_x2[sx], term_y2[sy], '0, '0);
        path[n]           = '0;
        path[n].point[0]  = '{re: coord_x2[sx], im: coord_y2[sy]};
        path[n].acc       = acc2[n];
        path[n].centre.re = centre_sat(acc2[n][1].re);
        path[n].centre.im = centre_sat(acc2[n][1].im);
        if (box_mode) begin
          path[n].base.re = box_base(path[n].centre.re, next_mod, 2);
          path[n].base.im = box_base(path[n].centre.im, next_mod, 2);
        end else begin
          path[n].base.re = nearest(path[n].centre.re, next_mod);
          path[n].base.im = nearest(path[n].centre.im, next_mod);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    cand_valid  <= valid;
    cand_metric <= metric;
    cand_path   <= path;
  end

`ifndef SYNTHESIS
  // the box holds the whole constellation of QPSK and 16-QAM, and 36 points otherwise
  mod_e [3:1] mod_q;

  always_ff @(posedge clk) begin
    mod_q <= {mod_q[2:1], mod};
  end

  a_box_points :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $countones(
      cand_valid
  ) == ((mod_q[3] == MOD_QPSK) ? 4 : (mod_q[3] == MOD_QAM16) ? 16 : ROOT_POINTS));
`endif

endmodule
