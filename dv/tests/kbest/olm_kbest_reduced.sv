module olm_kbest_reduced
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    localparam sizes_t SZ = olm_sizes(CFG_REDUCED)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [LLR_CLIP_W-1:0] llr_clip,

    input  logic                                    rec_valid,
    input  olm_cfg#(CFG_REDUCED)::kbest_rec_t       rec,
    input  mods_t                                   rec_mods,
    input  logic                     [LAYERS_W-1:0] rec_layers,
    output logic                  [QUEUE_IDX_W-1:0] rec_index,

    input logic                                             in_valid,
    input logic [QUEUE_IDX_W-1:0]                           in_index,
    input logic [SZ.kbest_layers-1:0][2*EST_W-1:0]          in_est,

    output logic                               out_valid,
    output olm_cfg#(CFG_REDUCED)::ul_out_beat_t out_llr
);

  olm_kbest #(
      .CFG(CFG_REDUCED)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .llr_clip  (llr_clip),
      .rec_valid (rec_valid),
      .rec       (rec),
      .rec_mods  (rec_mods),
      .rec_layers(rec_layers),
      .rec_index (rec_index),
      .in_valid  (in_valid),
      .in_index  (in_index),
      .in_est    (in_est),
      .out_valid (out_valid),
      .out_llr   (out_llr)
  );

endmodule
