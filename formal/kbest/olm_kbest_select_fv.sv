module olm_kbest_select_fv #(
    parameter int unsigned N = 8,
    parameter int unsigned K = 4,
    parameter int unsigned W = 4
) (
    input logic                clk,
    input logic                rst_in_n,
    input logic                in_valid,
    input logic [N-1:0]        cand_valid,
    input logic [N-1:0][W-1:0] cand_metric
);

  localparam int unsigned IDX_W = $clog2(N);

  // reset in the first cycle, later whenever the solver chooses
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q && rst_in_n;

  typedef logic [IDX_W-1:0] index_t;

  index_t [N-1:0] cand_index;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      cand_index[n] = index_t'(n);
    end
  end

  logic                  out_valid;
  logic   [K-1:0]        surv_valid;
  logic   [K-1:0][W-1:0] surv_metric;
  index_t [K-1:0]        surv_index;

  olm_kbest_select #(
      .N        (N),
      .K        (K),
      .METRIC_W (W),
      .payload_t(index_t)
  ) u_select (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .cand_valid  (cand_valid),
      .cand_metric (cand_metric),
      .cand_payload(cand_index),
      .out_valid   (out_valid),
      .surv_valid  (surv_valid),
      .surv_metric (surv_metric),
      .surv_payload(surv_index)
  );

  // the candidates of the selection that leaves now
  logic [1:0][N-1:0]        held_valid;
  logic [1:0][N-1:0][W-1:0] held_metric;

  always_ff @(posedge clk) begin
    held_valid  <= {held_valid[0], cand_valid};
    held_metric <= {held_metric[0], cand_metric};
  end

  // a ranks before b: valid first, then the smaller signed metric, then the lower index
  function automatic logic ranks_before(int unsigned a, int unsigned b);
    if (held_valid[1][a] != held_valid[1][b]) return held_valid[1][a];
    if (held_metric[1][a] != held_metric[1][b]) begin
      return $signed(held_metric[1][a]) < $signed(held_metric[1][b]);
    end
    return a < b;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && out_valid) begin
      for (int k = 0; k < K; k++) begin
        assert (surv_valid[k] == held_valid[1][surv_index[k]]);
        assert (surv_metric[k] == held_metric[1][surv_index[k]]);
        for (int j = 0; j < k; j++) begin
          assert (surv_index[j] != surv_index[k]);
        end
        for (int b = 0; b < N; b++) begin
          logic later;
          later = 1'b1;
          for (int j = 0; j <= k; j++) begin
            if (32'(surv_index[j]) == b) later = 1'b0;
          end
          if (later) assert (ranks_before(32'(surv_index[k]), b));
        end
      end
    end
  end

  // the selection is reached, also with ties and invalid candidates
  always_ff @(posedge clk) begin
    if (rst_n && out_valid) begin
      cover (surv_metric[0] == surv_metric[1] && surv_valid[1] && !surv_valid[K-1]);
    end
  end

endmodule
