module olm_kbest_select #(
    parameter int unsigned N = 32,
    parameter int unsigned K = 8,
    parameter int unsigned METRIC_W = 24,
    parameter type payload_t = logic,
    localparam int unsigned RANK_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    input logic                           in_valid,
    input logic     [N-1:0]               cand_valid,
    input logic     [N-1:0][METRIC_W-1:0] cand_metric,
    input payload_t [N-1:0]               cand_payload,

    output logic                           out_valid,
    output logic     [K-1:0]               surv_valid,
    output logic     [K-1:0][METRIC_W-1:0] surv_metric,
    output payload_t [K-1:0]               surv_payload
);

  if (K > N) begin : g_size_check
    $error("olm_kbest_select: K must not exceed N");
  end

  // candidate a ranks before b: valid first, then the smaller metric, then the lower index
  function automatic logic ranks_before(logic valid_a, logic signed [METRIC_W-1:0] metric_a,
                                        logic valid_b, logic signed [METRIC_W-1:0] metric_b,
                                        logic lower_index);
    if (valid_a != valid_b) return valid_a;
    if (metric_a != metric_b) return metric_a < metric_b;
    return lower_index;
  endfunction

  // pairwise comparison
  logic                           stage_valid;
  logic     [N-1:0][       N-1:0] ahead_q;
  logic     [N-1:0]               valid_q;
  logic     [N-1:0][METRIC_W-1:0] metric_q;
  payload_t [N-1:0]               payload_q;
  logic     [N-1:0][       N-1:0] ahead;

  always_comb begin
    ahead = '0;
    for (int a = 0; a < N; a++) begin
      for (int b = a + 1; b < N; b++) begin
        ahead[a][b] =
            ranks_before(cand_valid[a], cand_metric[a], cand_valid[b], cand_metric[b], 1'b1);
        ahead[b][a] = !ahead[a][b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= in_valid;
      out_valid   <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    ahead_q   <= ahead;
    valid_q   <= cand_valid;
    metric_q  <= cand_metric;
    payload_q <= cand_payload;
  end

  // rank and selection
  logic [N-1:0][RANK_W:0] rank;
  logic [K-1:0][N-1:0]    pick;

  always_comb begin
    for (int b = 0; b < N; b++) begin
      rank[b] = '0;
      for (int a = 0; a < N; a++) begin
        rank[b] += (RANK_W + 1)'(ahead_q[a][b]);
      end
    end
    for (int k = 0; k < K; k++) begin
      for (int b = 0; b < N; b++) begin
        pick[k][b] = (rank[b] == (RANK_W + 1)'(k));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < K; k++) begin
      surv_valid[k]   <= |(pick[k] & valid_q);
      surv_metric[k]  <= '0;
      surv_payload[k] <= '0;
      for (int b = 0; b < N; b++) begin
        if (pick[k][b]) begin
          surv_metric[k]  <= metric_q[b];
          surv_payload[k] <= payload_q[b];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // the picked candidates and the candidates they were picked from, one cycle later
  logic [K-1:0][  RANK_W-1:0] chosen;
  logic [K-1:0][  RANK_W-1:0] chosen_q;
  logic [K-1:0]               chosen_once;
  logic [K-1:0]               chosen_once_q;
  logic [N-1:0]               check_valid_q;
  logic [N-1:0][METRIC_W-1:0] check_metric_q;
  logic [K-1:0]               ranks_ok;

  always_comb begin
    for (int k = 0; k < K; k++) begin
      chosen[k]      = '0;
      chosen_once[k] = ($countones(pick[k]) == 1);
      for (int b = 0; b < N; b++) begin
        if (pick[k][b]) begin
          chosen[k] = RANK_W'(b);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    chosen_q       <= chosen;
    chosen_once_q  <= chosen_once;
    check_valid_q  <= valid_q;
    check_metric_q <= metric_q;
  end

  // survivor k ranks before every candidate that is not survivor 0 to k
  always_comb begin
    for (int k = 0; k < K; k++) begin
      ranks_ok[k] = chosen_once_q[k];
      for (int b = 0; b < N; b++) begin
        logic later;
        later = 1'b1;
        for (int j = 0; j <= k; j++) begin
          if (32'(chosen_q[j]) == b) later = 1'b0;
        end
        if (later && !ranks_before(
                check_valid_q[chosen_q[k]],
                check_metric_q[chosen_q[k]],
                check_valid_q[b],
                check_metric_q[b],
                32'(chosen_q[k]) < b
            )) begin
          ranks_ok[k] = 1'b0;
        end
      end
    end
  end

  a_survivors_rank_first :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> &ranks_ok);

  a_survivors_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (surv_metric[0] == check_metric_q[chosen_q[0]]) &&
                  (surv_valid[0] == check_valid_q[chosen_q[0]]));
`endif

endmodule
