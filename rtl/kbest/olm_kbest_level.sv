module olm_kbest_level
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    parameter int unsigned LEVELS = 4,
    parameter int unsigned LEVEL = 0,
    localparam bit ROOT = (LEVEL == 0),
    localparam int unsigned PARENTS = ROOT ? 1 : SURVIVORS,
    localparam int unsigned SLOTS = ROOT ? 4 : 2,
    localparam int unsigned CANDIDATES = PARENTS * SLOTS * SLOTS
) (
    input logic clk,
    input logic rst_n,

    // parents, with the modulation and couplings of this level in the same cycle
    input logic                                          in_valid,
    input logic                            [PARENTS-1:0] parent_valid,
    input metric_t                         [PARENTS-1:0] parent_metric,
    input olm_kbest_types#(LEVELS)::path_t [PARENTS-1:0] parent_path,
    input mod_e                                          mod,
    input coupling_t                       [ LEVELS-1:0] coupling,

    // one cycle after the parents
    input logic               active,
    input logic [ALPHA_W-1:0] alpha,
    input logic [  RHO_W-1:0] rho,
    input acc_t [ LEVELS-1:0] root_acc,

    // two cycles after the parents
    input mod_e next_mod,

    output logic                                            out_valid,
    output logic                            [SURVIVORS-1:0] surv_valid,
    output metric_t                         [SURVIVORS-1:0] surv_metric,
    output olm_kbest_types#(LEVELS)::path_t [SURVIVORS-1:0] surv_path
);

  typedef olm_kbest_types#(LEVELS)::path_t path_t;

  localparam int unsigned PROD_W = COUPLING_W + COORD_W;
  localparam int unsigned SUM_W = METRIC_W + TERM_W + 4;
  localparam bit HAS_NEXT = (LEVEL + 1 < LEVELS);
  localparam int unsigned NEXT = HAS_NEXT ? LEVEL + 1 : LEVEL;

  typedef logic signed [PROD_W-1:0] prod_t;

  // products of the couplings of a later level with the child coordinates of one parent
  typedef struct packed {
    prod_t [SLOTS-1:0] re_x;
    prod_t [SLOTS-1:0] im_x;
    prod_t [SLOTS-1:0] re_y;
    prod_t [SLOTS-1:0] im_y;
  } coupled_t;

  // The centre minus the coordinate is formed on the integer bits alone, because the coordinate
  // has no fraction bits, and the square does not depend on its sign.
  function automatic logic [DIST_W-1:0] distance(coord_t coord, logic signed [CENTRE_W-1:0] centre);
    logic signed [CENTRE_W-GRID_FRAC+1:0] whole;
    logic signed [          CENTRE_W+1:0] diff;
    logic signed [        2*CENTRE_W+3:0] square;
    whole  = (CENTRE_W - GRID_FRAC + 2)'(centre >>> GRID_FRAC) - (CENTRE_W - GRID_FRAC + 2)'(coord);
    diff   = {whole, centre[GRID_FRAC-1:0]};
    square = diff * diff;
    return DIST_W'(square >>> 16);
  endfunction

  function automatic logic [ENERGY_W-1:0] energy(logic signed [CENTRE_W-1:0] centre);
    logic signed [2*CENTRE_W-1:0] square;
    square = centre * centre;
    return ENERGY_W'(square >>> 16);
  endfunction

  function automatic logic [TERM_W-1:0] dist_term(logic [ALPHA_W-1:0] scale,
                                                  logic [DIST_W-1:0] square);
    logic [ALPHA_W+DIST_W-1:0] product;
    product = (ALPHA_W + DIST_W)'(scale) * (ALPHA_W + DIST_W)'(square);
    return TERM_W'(product >> 18);
  endfunction

  function automatic logic [TERM_W-1:0] energy_term(logic [RHO_W-1:0] scale,
                                                    logic [ENERGY_W-1:0] value);
    logic [RHO_W+ENERGY_W-1:0] product;
    product = (RHO_W + ENERGY_W)'(scale) * (RHO_W + ENERGY_W)'(value);
    return TERM_W'(product >> 20);
  endfunction

  function automatic metric_t metric_sum(metric_t parent, logic [TERM_W-1:0] term_x,
                                         logic [TERM_W-1:0] term_y, logic [TERM_W-1:0] energy_sum);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(parent) + $signed(SUM_W'(term_x)) + $signed(SUM_W'(term_y)) -
        $signed(SUM_W'(energy_sum));
    return (sum > SUM_W'(METRIC_MAX)) ? METRIC_MAX : metric_t'(sum);
  endfunction

  function automatic logic signed [CENTRE_W-1:0] centre_sat(logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(2 ** (CENTRE_W - 1) - 1)) return {1'b0, {(CENTRE_W - 1) {1'b1}}};
    if (value < -ACC_W'(2 ** (CENTRE_W - 1))) return {1'b1, {(CENTRE_W - 1) {1'b0}}};
    return CENTRE_W'(value);
  endfunction

  // child coordinates, distances and coupling products
  coord_t   [PARENTS-1:0][   SLOTS-1:0]             coord_x;
  coord_t   [PARENTS-1:0][   SLOTS-1:0]             coord_y;
  logic     [PARENTS-1:0][   SLOTS-1:0][DIST_W-1:0] dist_x;
  logic     [PARENTS-1:0][   SLOTS-1:0][DIST_W-1:0] dist_y;
  logic     [PARENTS-1:0][ENERGY_W-1:0]             energy_x;
  logic     [PARENTS-1:0][ENERGY_W-1:0]             energy_y;
  logic     [  SLOTS-1:0]                           inside_x;
  logic     [  SLOTS-1:0]                           inside_y;
  coupled_t [PARENTS-1:0][  LEVELS-1:0]             coupled;

  always_comb begin
    coupled = '0;
    for (int p = 0; p < PARENTS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        coord_x[p][s] = parent_path[p].base.re + coord_t'(2 * s);
        coord_y[p][s] = parent_path[p].base.im + coord_t'(2 * s);
        dist_x[p][s]  = distance(coord_x[p][s], parent_path[p].centre.re);
        dist_y[p][s]  = distance(coord_y[p][s], parent_path[p].centre.im);
        for (int t = LEVEL + 1; t < LEVELS; t++) begin
          coupled[p][t].re_x[s] = PROD_W'(coupling[t].re) * PROD_W'(coord_x[p][s]);
          coupled[p][t].im_x[s] = PROD_W'(coupling[t].im) * PROD_W'(coord_x[p][s]);
          coupled[p][t].re_y[s] = PROD_W'(coupling[t].re) * PROD_W'(coord_y[p][s]);
          coupled[p][t].im_y[s] = PROD_W'(coupling[t].im) * PROD_W'(coord_y[p][s]);
        end
      end
      energy_x[p] = energy(parent_path[p].centre.re);
      energy_y[p] = energy(parent_path[p].centre.im);
    end
    for (int s = 0; s < SLOTS; s++) begin
      inside_x[s] = (int'(coord_x[0][s]) < (2 << mod));
      inside_y[s] = (int'(coord_y[0][s]) < (2 << mod));
    end
  end

  logic                                             stage1_valid;
  logic     [PARENTS-1:0]                           valid1;
  metric_t  [PARENTS-1:0]                           metric1;
  path_t    [PARENTS-1:0]                           path1;
  coord_t   [PARENTS-1:0][   SLOTS-1:0]             coord_x1;
  coord_t   [PARENTS-1:0][   SLOTS-1:0]             coord_y1;
  logic     [PARENTS-1:0][   SLOTS-1:0][DIST_W-1:0] dist_x1;
  logic     [PARENTS-1:0][   SLOTS-1:0][DIST_W-1:0] dist_y1;
  logic     [PARENTS-1:0][ENERGY_W-1:0]             energy_x1;
  logic     [PARENTS-1:0][ENERGY_W-1:0]             energy_y1;
  logic     [  SLOTS-1:0]                           inside_x1;
  logic     [  SLOTS-1:0]                           inside_y1;
  coupled_t [PARENTS-1:0][  LEVELS-1:0]             coupled1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    valid1    <= parent_valid;
    metric1   <= parent_metric;
    path1     <= parent_path;
    coord_x1  <= coord_x;
    coord_y1  <= coord_y;
    dist_x1   <= dist_x;
    dist_y1   <= dist_y;
    energy_x1 <= energy_x;
    energy_y1 <= energy_y;
    inside_x1 <= inside_x;
    inside_y1 <= inside_y;
    coupled1  <= coupled;
  end

  // distance and energy terms, candidate validity, centres of the later levels
  logic [   PARENTS-1:0][ SLOTS-1:0][TERM_W-1:0] term_x;
  logic [   PARENTS-1:0][ SLOTS-1:0][TERM_W-1:0] term_y;
  logic [   PARENTS-1:0][TERM_W-1:0]             energy_sum;
  logic [CANDIDATES-1:0]                         valid;
  acc_t [CANDIDATES-1:0][LEVELS-1:0]             acc;

  always_comb begin
    for (int n = 0; n < CANDIDATES; n++) begin
      for (int t = 0; t < LEVELS; t++) begin
        acc[n][t] = '0;
      end
    end
    for (int p = 0; p < PARENTS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        term_x[p][s] = active ? dist_term(alpha, dist_x1[p][s]) : '0;
        term_y[p][s] = active ? dist_term(alpha, dist_y1[p][s]) : '0;
      end
      if (ROOT || !active) begin
        energy_sum[p] = '0;
      end else begin
        energy_sum[p] = energy_term(rho, energy_x1[p]) + energy_term(rho, energy_y1[p]);
      end
      for (int sy = 0; sy < SLOTS; sy++) begin
        for (int sx = 0; sx < SLOTS; sx++) begin
          if (ROOT) begin
            valid[(p*SLOTS+sy)*SLOTS+sx] = valid1[p] && inside_x1[sx] && inside_y1[sy];
          end else begin
            valid[(p*SLOTS+sy)*SLOTS+sx] = valid1[p] && (active || (sx == 0 && sy == 0));
          end
          for (int t = LEVEL + 1; t < LEVELS; t++) begin
            acc[(p*SLOTS+sy)*SLOTS+sx][t].re = (ROOT ? root_acc[t].re : path1[p].acc[t].re) -
                ACC_W'(coupled1[p][t].re_x[sx]) + ACC_W'(coupled1[p][t].im_y[sy]);
            acc[(p*SLOTS+sy)*SLOTS+sx][t].im = (ROOT ? root_acc[t].im : path1[p].acc[t].im) -
                ACC_W'(coupled1[p][t].re_y[sy]) - ACC_W'(coupled1[p][t].im_x[sx]);
          end
        end
      end
    end
  end

  logic                                             stage2_valid;
  logic    [CANDIDATES-1:0]                         valid2;
  metric_t [   PARENTS-1:0]                         metric2;
  path_t   [   PARENTS-1:0]                         path2;
  coord_t  [   PARENTS-1:0][ SLOTS-1:0]             coord_x2;
  coord_t  [   PARENTS-1:0][ SLOTS-1:0]             coord_y2;
  logic    [   PARENTS-1:0][ SLOTS-1:0][TERM_W-1:0] term_x2;
  logic    [   PARENTS-1:0][ SLOTS-1:0][TERM_W-1:0] term_y2;
  logic    [   PARENTS-1:0][TERM_W-1:0]             energy_sum2;
  acc_t    [CANDIDATES-1:0][LEVELS-1:0]             acc2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    valid2      <= valid;
    metric2     <= metric1;
    path2       <= path1;
    coord_x2    <= coord_x1;
    coord_y2    <= coord_y1;
    term_x2     <= term_x;
    term_y2     <= term_y;
    energy_sum2 <= energy_sum;
    acc2        <= acc;
  end

  // partial metrics and the box of the next level
  metric_t [CANDIDATES-1:0] metric;
  path_t   [CANDIDATES-1:0] path;

  always_comb begin
    for (int p = 0; p < PARENTS; p++) begin
      for (int sy = 0; sy < SLOTS; sy++) begin
        for (int sx = 0; sx < SLOTS; sx++) begin
          metric[(p*SLOTS+sy)*SLOTS+sx] =
              metric_sum(ROOT ? '0 : metric2[p], term_x2[p][sx], term_y2[p][sy], energy_sum2[p]);
          path[(p*SLOTS+sy)*SLOTS+sx] = path2[p];
          path[(p*SLOTS+sy)*SLOTS+sx].point[LEVEL] = '{re: coord_x2[p][sx], im: coord_y2[p][sy]};
          path[(p*SLOTS+sy)*SLOTS+sx].acc = acc2[(p*SLOTS+sy)*SLOTS+sx];
          path[(p*SLOTS+sy)*SLOTS+sx].centre = '0;
          path[(p*SLOTS+sy)*SLOTS+sx].base = '0;
        end
      end
    end
    if (HAS_NEXT) begin
      for (int n = 0; n < CANDIDATES; n++) begin
        path[n].centre.re = centre_sat(acc2[n][NEXT].re);
        path[n].centre.im = centre_sat(acc2[n][NEXT].im);
        path[n].base.re   = box_base(path[n].centre.re, next_mod, 1'b0);
        path[n].base.im   = box_base(path[n].centre.im, next_mod, 1'b0);
      end
    end
  end

  logic                     stage3_valid;
  logic    [CANDIDATES-1:0] valid3;
  metric_t [CANDIDATES-1:0] metric3;
  path_t   [CANDIDATES-1:0] path3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    valid3  <= valid2;
    metric3 <= metric;
    path3   <= path;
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
      .in_valid    (stage3_valid),
      .cand_valid  (valid3),
      .cand_metric (metric3),
      .cand_payload(path3),
      .out_valid   (out_valid),
      .surv_valid  (surv_valid),
      .surv_metric (surv_metric),
      .surv_payload(surv_path)
  );

`ifndef SYNTHESIS
  a_spaced_input :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  // survivors leave sorted, valid ones first
  for (genvar k = 1; k < SURVIVORS; k++) begin : g_sorted
    a_survivors_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (surv_valid[k-1] >= surv_valid[k]) &&
        (!(surv_valid[k-1] && surv_valid[k]) || (surv_metric[k-1] <= surv_metric[k])));
  end

  a_best_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      in_valid, 5
  ) && $past(
      parent_valid[0], 5
  ) |-> surv_valid[0]);
`endif

endmodule
