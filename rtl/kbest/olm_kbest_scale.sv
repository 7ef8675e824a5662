module olm_kbest_scale
  import olm_pkg::*;
  import olm_kbest_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned LEVELS = SZ.kbest_layers
) (
    input logic clk,
    input logic rst_n,

    input logic                                        rec_valid,
    input olm_cfg#(CFG)::kbest_rec_t                   rec,
    input mods_t                                       rec_mods,
    input logic                      [   LAYERS_W-1:0] rec_layers,
    input logic                      [QUEUE_IDX_W-1:0] rec_index,

    output logic                                               wr_valid,
    output logic                             [QUEUE_IDX_W-1:0] wr_index,
    output olm_kbest_types#(LEVELS)::entry_t                   wr_entry
);

  typedef olm_kbest_types#(LEVELS)::entry_t entry_t;
  localparam int unsigned PAIR_SLOTS = olm_kbest_types#(LEVELS)::PAIR_SLOTS;

  // record pair of layers j > i
  function automatic int unsigned record_pair(int unsigned j, int unsigned i);
    return i * (2 * LEVELS - i - 1) / 2 + j - i - 1;
  endfunction

  // capture
  logic                                         valid1;
  logic                       [QUEUE_IDX_W-1:0] index1;
  olm_cfg #(CFG)::kbest_rec_t                   rec1;
  mods_t                                        mods1;
  logic                       [   LAYERS_W-1:0] layers1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= rec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      index1 <= rec_index;
      rec1   <= rec;
      mods1  <= rec_mods;
      // a linear or empty group gets a defined layer count, its search output is not used
      if (rec_layers == '0 || 32'(rec_layers) > LEVELS) begin
        layers1 <= LAYERS_W'(LEVELS);
      end else begin
        layers1 <= rec_layers;
      end
    end
  end

  // record fields in level order, level l searching layer layers - 1 - l
  typedef struct packed {
    logic [KBEST_REC_W-1:0] bias;
    logic [KBEST_REC_W-1:0] energy;
    logic [KBEST_REC_W-1:0] distance;
    mod_e                   mod;
    logic                   active;
  } level_raw_t;

  level_raw_t          [    LEVELS-1:0]       level_raw;
  kbest_rec_coupling_t [PAIR_SLOTS-1:0]       coupling_raw;
  logic                [PAIR_SLOTS-1:0][15:0] ratio_raw;

  always_comb begin
    level_raw    = '0;
    coupling_raw = '0;
    ratio_raw    = '0;
    for (int l = 0; l < LEVELS; l++) begin
      for (int i = 0; i < LEVELS; i++) begin
        if (l < 32'(layers1) && 32'(layers1) - 1 - l == i) begin
          level_raw[l].bias   = rec1.layer[i].bias;
          level_raw[l].energy = rec1.layer[i].energy_scale;
          level_raw[l].distance   = rec1.layer[i].dist_scale;
          level_raw[l].mod    = mods1[i];
          level_raw[l].active = 1'b1;
        end
      end
    end
    for (int target = 1; target < LEVELS; target++) begin
      for (int source = 0; source < target; source++) begin
        for (int j = 1; j < LEVELS; j++) begin
          for (int i = 0; i < j; i++) begin
            if (target < 32'(layers1) && 32'(layers1) - 1 - source == j &&
                32'(layers1) - 1 - target == i) begin
              coupling_raw[level_pair(target, source)] = rec1.coupling[record_pair(j, i)];
              ratio_raw[level_pair(target, source)]    = ratio(mods1[i], mods1[j]);
            end
          end
        end
      end
    end
  end

  logic                                        valid2;
  logic                [QUEUE_IDX_W-1:0]       index2;
  logic                [   LAYERS_W-1:0]       layers2;
  level_raw_t          [     LEVELS-1:0]       level2;
  kbest_rec_coupling_t [ PAIR_SLOTS-1:0]       coupling2;
  logic                [ PAIR_SLOTS-1:0][15:0] ratio2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= valid1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1) begin
      index2    <= index1;
      layers2   <= layers1;
      level2    <= level_raw;
      coupling2 <= coupling_raw;
      ratio2    <= ratio_raw;
    end
  end

  // scaling to the grid of each level
  function automatic logic signed [COUPLING_W-1:0] scale_coupling(
      logic signed [KBEST_REC_W-1:0] value, logic [15:0] factor);
    logic signed [KBEST_REC_W+16:0] product;
    product = value * $signed({1'b0, factor});
    return COUPLING_W'(product >>> 16);
  endfunction

  entry_t entry;

  always_comb begin
    entry        = '0;
    entry.layers = layers2;
    for (int l = 0; l < LEVELS; l++) begin
      logic [KBEST_REC_W+19:0] alpha_full;
      logic [KBEST_REC_W+19:0] rho_full;
      logic [KBEST_REC_W+15:0] bias_full;
      bias_full = (KBEST_REC_W + 16)'(level2[l].bias) * (KBEST_REC_W + 16)'(kappa(level2[l].mod));
      alpha_full = (KBEST_REC_W + 20)'(level2[l].distance) *
          (KBEST_REC_W + 20)'(inv_norm(level2[l].mod));
      rho_full = (KBEST_REC_W + 20)'(level2[l].energy) *
          (KBEST_REC_W + 20)'(inv_norm(level2[l].mod));
      entry.level[l].active = level2[l].active;
      entry.level[l].mod = level2[l].mod;
      entry.level[l].bias = BIAS_W'(bias_full >> 20);
      entry.level[l].alpha = ((alpha_full >> 12) > (KBEST_REC_W + 20)'(2 ** ALPHA_W - 1)) ?
          {ALPHA_W{1'b1}} : ALPHA_W'(alpha_full >> 12);
      entry.level[l].rho = RHO_W'(rho_full >> 26);
    end
    for (int p = 0; p < PAIR_SLOTS; p++) begin
      entry.coupling[p].re = scale_coupling(coupling2[p].re, ratio2[p]);
      entry.coupling[p].im = scale_coupling(coupling2[p].im, ratio2[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2) begin
      wr_index <= index2;
      wr_entry <= entry;
    end
  end

endmodule
