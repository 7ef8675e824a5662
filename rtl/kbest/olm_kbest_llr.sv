module olm_kbest_llr
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    parameter int unsigned LEVELS = 4,
    parameter int unsigned OUT_W  = 512
) (
    input logic clk,
    input logic rst_n,

    input logic                                             in_valid,
    input logic                            [ SURVIVORS-1:0] surv_valid,
    input metric_t                         [ SURVIVORS-1:0] surv_metric,
    input olm_kbest_types#(LEVELS)::path_t [ SURVIVORS-1:0] surv_path,
    input mod_e                            [    LEVELS-1:0] mod,
    input logic                            [  LAYERS_W-1:0] layers,
    input logic                            [LLR_CLIP_W-1:0] llr_clip,

    output logic             out_valid,
    output logic [OUT_W-1:0] out_llr
);

  localparam int unsigned DIFF_W = METRIC_W + 1;

  if (OUT_W < LEVELS * LLR_PER_LAYER * LLR_W) begin : g_width_check
    $error("olm_kbest_llr: the output beat must hold 8 LLR words per level");
  end

  // labels of the survivors and their metric distances to survivor 0, limited by the clip
  logic [SURVIVORS-1:0][    LEVELS-1:0][LLR_PER_LAYER-1:0] label;
  logic [SURVIVORS-1:0][LLR_CLIP_W-1:0]                    gap;

  always_comb begin
    for (int k = 0; k < SURVIVORS; k++) begin
      logic signed [DIFF_W-1:0] diff;
      diff   = DIFF_W'(surv_metric[k]) - DIFF_W'(surv_metric[0]);
      gap[k] = (diff > $signed(DIFF_W'(llr_clip))) ? llr_clip : LLR_CLIP_W'(diff);
      for (int l = 0; l < LEVELS; l++) begin
        logic [3:0] bits_x;
        logic [3:0] bits_y;
        bits_x = coord_bits(surv_path[k].point[l].re, mod[l]);
        bits_y = coord_bits(surv_path[k].point[l].im, mod[l]);
        for (int t = 0; t < 4; t++) begin
          label[k][l][2*t]   = bits_x[t];
          label[k][l][2*t+1] = bits_y[t];
        end
      end
    end
  end

  logic                                                     valid1;
  logic [ SURVIVORS-1:0]                                    surv_valid1;
  logic [ SURVIVORS-1:0][    LEVELS-1:0][LLR_PER_LAYER-1:0] label1;
  logic [ SURVIVORS-1:0][LLR_CLIP_W-1:0]                    gap1;
  mod_e [    LEVELS-1:0]                                    mod1;
  logic [  LAYERS_W-1:0]                                    layers1;
  logic [LLR_CLIP_W-1:0]                                    clip1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    surv_valid1 <= surv_valid;
    label1      <= label;
    gap1        <= gap;
    mod1        <= mod;
    layers1     <= layers;
    clip1       <= llr_clip;
  end

  // LLR per bit: the first survivor in rank order with the other bit value gives the magnitude
  logic [OUT_W-1:0] llr;

  always_comb begin
    llr = '0;
    for (int l = 0; l < LEVELS; l++) begin
      for (int b = 0; b < LLR_PER_LAYER; b++) begin
        logic [LLR_CLIP_W-1:0] magnitude;
        logic [     LLR_W-1:0] word;
        magnitude = clip1;
        for (int k = SURVIVORS - 1; k > 0; k--) begin
          if (surv_valid1[k] && (label1[k][l][b] != label1[0][l][b])) begin
            magnitude = gap1[k];
          end
        end
        word = label1[0][l][b] ? -LLR_W'(magnitude) : LLR_W'(magnitude);
        for (int i = 0; i < LEVELS; i++) begin
          if (l < 32'(layers1) && 32'(layers1) - 1 - l == i && b < 2 * (int'(mod1[l]) + 1)) begin
            llr[(LLR_PER_LAYER*i+b)*LLR_W+:LLR_W] = word;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid1;
    end
  end

  always_ff @(posedge clk) begin
    out_llr <= llr;
  end

`ifndef SYNTHESIS
  a_best_valid :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> surv_valid[0]);
`endif

endmodule
