module olm_wform_mac
  import olm_pkg::*;
  import olm_wform_pkg::*;
#(
    localparam int unsigned CMUL_LAT = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  mac_tag_t                        in_tag,
    // A^-1 row and its selection arrive one cycle ahead of in_valid
    input  logic        [       MROW_W-1:0] coef_row,
    input  logic        [STEPS_PER_ROW-1:0] coef_pick[      2][COEF_GROUPS],
    input  logic                            coef_conj[      2][COEF_GROUPS],
    input  logic        [       HVEC_W-1:0] h_even,
    input  logic        [       HVEC_W-1:0] h_odd,
    output logic                            row_valid,
    output row_tag_t                        row_tag,
    output logic signed [        ACC_W-1:0] row_re   [NUM_ANT],
    output logic signed [        ACC_W-1:0] row_im   [NUM_ANT]
);

  localparam logic signed [MANT_W-1:0] MANT_MAX = {1'b0, {(MANT_W - 1) {1'b1}}};

  logic signed [ WPROD_W-1:0] prod_re    [       2] [NUM_ANT];
  logic signed [ WPROD_W-1:0] prod_im    [       2] [NUM_ANT];
  logic        [CMUL_LAT-1:0] valid_pipe;
  mac_tag_t                   tag_pipe   [CMUL_LAT];
  logic        [  HVEC_W-1:0] h_vec      [       2];

  assign h_vec[0] = h_even;
  assign h_vec[1] = h_odd;

  // m * conj(h) is formed as -j * (m * swap(h)), so no sample is negated. The accumulators add
  // the imaginary products into the real part and subtract the real products from the
  // imaginary part.
  for (genvar l = 0; l < 2; l++) begin : g_layer
    for (genvar g = 0; g < COEF_GROUPS; g++) begin : g_group
      logic        [MCPLX_W-1:0] picked;
      logic signed [ MANT_W-1:0] picked_im;
      logic        [MCPLX_W-1:0] coef;

      // coefficient select
      always_comb begin
        picked = '0;
        for (int s = 0; s < STEPS_PER_ROW; s++) begin
          if (coef_pick[l][g][s]) begin
            picked = picked | coef_row[MCPLX_W*(2*s+l)+:MCPLX_W];
          end
        end
      end

      assign picked_im = picked[MCPLX_W-1:MANT_W];

      // The downlink uses the conjugated row of A^-1. -2^23 has no negative in 24 bits and
      // becomes 2^23 - 1. Every group has its own register, so that no coefficient net reaches
      // more than 16 multipliers.
      (* keep *)
      always_ff @(posedge clk) begin
        if (!coef_conj[l][g]) begin
          coef <= picked;
        end else if (picked_im == {1'b1, {(MANT_W - 1) {1'b0}}}) begin
          coef <= {MANT_MAX, picked[MANT_W-1:0]};
        end else begin
          coef <= {-picked_im, picked[MANT_W-1:0]};
        end
      end

      for (genvar a = GROUP_ANT * g; a < GROUP_ANT * (g + 1); a++) begin : g_ant
        olm_cmul3 #(
            .AW(MANT_W),
            .BW(SAMPLE_W)
        ) u_cmul (
            .clk (clk),
            .en  (1'b1),
            .a_re(coef[MANT_W-1:0]),
            .a_im(coef[MCPLX_W-1:MANT_W]),
            .b_re(h_vec[l][CPLX_W*a+SAMPLE_W+:SAMPLE_W]),
            .b_im(h_vec[l][CPLX_W*a+:SAMPLE_W]),
            .p_re(prod_re[l][a]),
            .p_im(prod_im[l][a])
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[CMUL_LAT-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= in_tag;
    for (int s = 1; s < CMUL_LAT; s++) begin
      tag_pipe[s] <= tag_pipe[s-1];
    end
  end

  // accumulator controls, one copy per multiplier group
  logic group_valid[COEF_GROUPS];
  logic group_first[COEF_GROUPS];
  logic group_last [COEF_GROUPS];

  for (genvar g = 0; g < COEF_GROUPS; g++) begin : g_control
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid[g] <= 1'b0;
      end else begin
        group_valid[g] <= valid_pipe[CMUL_LAT-2];
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      group_first[g] <= tag_pipe[CMUL_LAT-2].first;
      group_last[g]  <= tag_pipe[CMUL_LAT-2].last;
    end
  end

  // accumulate eight steps, the last one goes straight to the row register
  logic                    prod_valid;
  mac_tag_t                prod_tag;
  logic signed [ACC_W-1:0] acc_re     [NUM_ANT];
  logic signed [ACC_W-1:0] acc_im     [NUM_ANT];
  logic signed [ACC_W-1:0] next_re    [NUM_ANT];
  logic signed [ACC_W-1:0] next_im    [NUM_ANT];

  assign prod_valid = valid_pipe[CMUL_LAT-1];
  assign prod_tag   = tag_pipe[CMUL_LAT-1];

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      next_re[a] = (group_first[a/GROUP_ANT] ? '0 : acc_re[a]) + ACC_W'(prod_im[0][a])
                 + ACC_W'(prod_im[1][a]);
      next_im[a] = (group_first[a/GROUP_ANT] ? '0 : acc_im[a]) - ACC_W'(prod_re[0][a])
                 - ACC_W'(prod_re[1][a]);
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_ANT; a++) begin
      if (group_valid[a/GROUP_ANT]) begin
        if (group_last[a/GROUP_ANT]) begin
          row_re[a] <= next_re[a];
          row_im[a] <= next_im[a];
        end else begin
          acc_re[a] <= next_re[a];
          acc_im[a] <= next_im[a];
        end
      end
    end
    if (prod_valid && prod_tag.last) begin
      row_tag <= prod_tag.row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= prod_valid && prod_tag.last;
    end
  end

`ifndef SYNTHESIS
  for (genvar g = 0; g < COEF_GROUPS; g++) begin : g_control_check
    a_group_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
      group_valid[g] == prod_valid && (!prod_valid || group_first[g] == prod_tag.first
                                       && group_last[g] == prod_tag.last));
  end
`endif

endmodule
