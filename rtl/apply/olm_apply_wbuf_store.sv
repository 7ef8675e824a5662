module olm_apply_wbuf_store
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type side_t = logic,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned NUM_BUF = 2
) (
    input logic clk,

    // writes into the buffer being filled
    input logic                        fill_sel,
    input logic                        row_we,
    input logic  [SZ.ws_row_idx_w-1:0] row_idx,
    input logic  [    SZ.ws_row_w-1:0] row_data,
    input logic                        side_we,
    input side_t                       side_data,

    // weight read
    input  logic                                        rd_sel,
    input  logic                                        rd_half,
    output olm_cfg#(CFG)::ant_beat_t [SZ.num_layer-1:0] rd_weight,

    // sideband of both buffers
    output side_t [NUM_BUF-1:0] side
);

  localparam int unsigned NL = SZ.num_layer;

  // storage, packed so that synthesis keeps it in flops
  logic  [NUM_BUF-1:0][NL-1:0][SZ.ws_row_w-1:0] weight_q;
  side_t [NUM_BUF-1:0]                          side_q;

  // buffer writes
  for (genvar b = 0; b < NUM_BUF; b++) begin : g_buf
    for (genvar k = 0; k < NL; k++) begin : g_row
      always_ff @(posedge clk) begin
        if (row_we && (fill_sel == 1'(b)) && (32'(row_idx) == k)) begin
          weight_q[b][k] <= row_data;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (side_we && (fill_sel == 1'(b))) begin
        side_q[b] <= side_data;
      end
    end
  end

  assign side = side_q;

  // weight read
  for (genvar k = 0; k < NL; k++) begin : g_read
    assign rd_weight[k] = weight_q[rd_sel][k][rd_half*SZ.ant_beat_w+:SZ.ant_beat_w];
  end

endmodule
