module olm_kbest_level
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    parameter int unsigned LEVELS = 4,
    parameter int unsigned LEVEL = 2,
    localparam int unsigned SLOTS = 2,
    localparam int unsigned CANDIDATES = SURVIVORS * SLOTS * SLOTS
) (
    input logic clk,
    // the assertions sample the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // survivors of the level above, with the couplings of this level in the same cycle
    input logic                                            in_valid,
    input logic                            [SURVIVORS-1:0] parent_valid,
    input metric_t                         [SURVIVORS-1:0] parent_metric,
    input olm_kbest_types#(LEVELS)::path_t [SURVIVORS-1:0] parent_path,
    input coupling_t                       [   LEVELS-1:0] coupling,

    // one cycle later
    input logic               active,
    input logic [ALPHA_W-1:0] alpha,
    input logic [  RHO_W-1:0] rho,

    // two cycles later
    input mod_e next_mod,

    output logic                                            out_valid,
    output logic                            [SURVIVORS-1:0] surv_valid,
    output metric_t                         [SURVIVORS-1:0] surv_metric,
    output olm_kbest_types#(LEVELS)::path_t [SURVIVORS-1:0] surv_path
);

  typedef olm_kbest_types#(LEVELS)::path_t path_t;

  localparam int unsigned PROD_W = COUPLING_W + COORD_W;
  localparam bit HAS_NEXT = (LEVEL + 1 < LEVELS);
  localparam int unsigned NEXT = HAS_NEXT ? LEVEL + 1 : LEVEL;

  typedef logic signed [PROD_W-1:0] prod_t;

  // couplings of a later level times the child coordinates of one survivor
  typedef struct packed {
    prod_t [SLOTS-1:0] re_x;
    prod_t [SLOTS-1:0] im_x;
    prod_t [SLOTS-1:0] re_y;
    prod_t [SLOTS-1:0] im_y;
  } coupled_t;

  // child coordinates, distances and coupling products
  coord_t   [SURVIVORS-1:0][   SLOTS-1:0]             coord_x;
  coord_t   [SURVIVORS-1:0][   SLOTS-1:0]             coord_y;
  logic     [SURVIVORS-1:0][   SLOTS-1:0][DIST_W-1:0] dist_x;
  logic     [SURVIVORS-1:0][   SLOTS-1:0][DIST_W-1:0] dist_y;
  logic     [SURVIVORS-1:0][ENERGY_W-1:0]             energy_x;
  logic     [SURVIVORS-1:0][ENERGY_W-1:0]             energy_y;
  coupled_t [SURVIVORS-1:0][  LEVELS-1:0]             coupled;

  always_comb begin
    coupled = '0;
    for (int p = 0; p < SURVIVORS; p++) begin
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
  end

  logic                                               stage1_valid;
  logic     [SURVIVORS-1:0]                           valid1;
  metric_t  [SURVIVORS-1:0]                           metric1;
  path_t    [SURVIVORS-1:0]                           path1;
  coord_t   [SURVIVORS-1:0][   SLOTS-1:0]             coord_x1;
  coord_t   [SURVIVORS-1:0][   SLOTS-1:0]             coord_y1;
  logic     [SURVIVORS-1:0][   SLOTS-1:0][DIST_W-1:0] dist_x1;
  logic     [SURVIVORS-1:0][   SLOTS-1:0][DIST_W-1:0] dist_y1;
  logic     [SURVIVORS-1:0][ENERGY_W-1:0]             energy_x1;
  logic     [SURVIVORS-1:0][ENERGY_W-1:0]             energy_y1;
  coupled_t [SURVIVORS-1:0][  LEVELS-1:0]             coupled1;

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
    coupled1  <= coupled;
  end

  // distance and energy terms, candidate validity, centres of the later levels
  logic [ SURVIVORS-1:0][ SLOTS-1:0][TERM_W-1:0] term_x;
  logic [ SURVIVORS-1:0][ SLOTS-1:0][TERM_W-1:0] term_y;
  logic [ SURVIVORS-1:0][TERM_W-1:0]             energy_term_x;
  logic [ SURVIVORS-1:0][TERM_W-1:0]             energy_term_y;
  logic [CANDIDATES-1:0]                         valid;
  acc_t [CANDIDATES-1:0][LEVELS-1:0]             acc;

  always_comb begin
    for (int n = 0; n < CANDIDATES; n++) begin
      for (int t = 0; t < LEVELS; t++) begin
        acc[n][t] = '0;
      end
    end
    for (int p = 0; p < SURVIVORS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        term_x[p][s] = active ? dist_term(alpha, dist_x1[p][s]) : '0;
        term_y[p][s] = active ? dist_term(alpha, dist_y1[p][s]) : '0;
      end
      energy_term_x[p] = active ? energy_term(rho, energy_x1[p]) : '0;
      energy_term_y[p] = active ? energy_term(rho, energy_y1[p]) : '0;
      for (int sy = 0; sy < SLOTS; sy++) begin
        for (int sx = 0; sx < SLOTS; sx++) begin
          // a level below the group's layers passes each survivor on as its first child
          valid[(p*SLOTS+sy)*SLOTS+sx] = valid1[p] && (active || (sx == 0 && sy == 0));
          for (int t = LEVEL + 1; t < LEVELS; t++) begin
            acc[(p*SLOTS+sy)*SLOTS+sx][t].re = path1[p].acc[t].re -
                ACC_W'(coupled1[p][t].re_x[sx]) + ACC_W'(coupled1[p][t].im_y[sy]);
            acc[(p*SLOTS+sy)*SLOTS+sx][t].im = path1[p].acc[t].im -
                ACC_W'(coupled1[p][t].re_y[sy]) - ACC_W'(coupled1[p][t].im_x[sx]);
          end
        end
      end
    end
  end

  logic                                             stage2_valid;
  logic    [CANDIDATES-1:0]                         valid2;
  metric_t [ SURVIVORS-1:0]                         metric2;
  path_t   [ SURVIVORS-1:0]                         path2;
  coord_t  [ SURVIVORS-1:0][ SLOTS-1:0]             coord_x2;
  coord_t  [ SURVIVORS-1:0][ SLOTS-1:0]             coord_y2;
  logic    [ SURVIVORS-1:0][ SLOTS-1:0][TERM_W-1:0] term_x2;
  logic    [ SURVIVORS-1:0][ SLOTS-1:0][TERM_W-1:0] term_y2;
  logic    [ SURVIVORS-1:0][TERM_W-1:0]             energy_term_x2;
  logic    [ SURVIVORS-1:0][TERM_W-1:0]             energy_term_y2;
  acc_t    [CANDIDATES-1:0][LEVELS-1:0]             acc2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    valid2         <= valid;
    metric2        <= metric1;
    path2          <= path1;
    coord_x2       <= coord_x1;
    coord_y2       <= coord_y1;
    term_x2        <= term_x;
    term_y2        <= term_y;
    energy_term_x2 <= energy_term_x;
    energy_term_y2 <= energy_term_y;
    acc2           <= acc;
  end

  // partial metrics and the box of the next level
  metric_t [CANDIDATES-1:0] metric;
  path_t   [CANDIDATES-1:0] path;

  always_comb begin
    for (int p = 0; p < SURVIVORS; p++) begin
      for (int sy = 0; sy < SLOTS; sy++) begin
        for (int sx = 0; sx < SLOTS; sx++) begin
          metric[(p*SLOTS+sy)*SLOTS+sx] = metric_sum(metric2[p], term_x2[p][sx], term_y2[p][sy],
                                                     energy_term_x2[p], energy_term_y2[p]);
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
        path[n].base.re   = box_base(path[n].centre.re, next_mod, 2);
        path[n].base.im   = box_base(path[n].centre.im, next_mod, 2);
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

  // every valid survivor has four valid children, or one below the group's layers
  a_best_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && $past(
      in_valid, 5
  ) && $past(
      parent_valid[0], 5
  ) |-> surv_valid[0]);
`endif

endmodule
