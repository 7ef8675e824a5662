module olm_wstore_port
  import olm_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned DEPTH = 1275,
    // reads are enabled by a flag taken at the start of a read, not by the whole read
    parameter bit READ_FLAG = 1'b0,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned ROW_W = SZ.ws_row_w
) (
    input  logic             clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the reset, the logic uses it only asynchronously
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic             rd_start,
    // verilator lint_off UNUSEDSIGNAL
    // read only with READ_FLAG
    input  logic             rd_start_read,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [   AW-1:0] rd_start_addr,
    input  logic             rd_last,
    input  logic             wr_start,
    input  logic [   AW-1:0] wr_start_addr,
    input  logic             wr_valid,
    input  logic             wr_fire,
    input  logic             wr_done,
    input  logic [ROW_W-1:0] wdata,
    output logic [ROW_W-1:0] rdata
);

  localparam int unsigned SLICE_ANT = (SZ.num_ant < 8) ? SZ.num_ant : 8;
  localparam int unsigned SLICE_W = SLICE_ANT * SZ.cplx_w;
  localparam int unsigned SLICES = SZ.num_ant / SLICE_ANT;

  // One port, and a read wins, because the bank holds the row handshake low while it reads. The
  // RAM is split into slices of SLICE_ANT antennas, and every slice has its own read and write
  // addresses and its own copies of the read and row state, so that no net reaches more than the
  // macros of one slice. The copies take the same next state as the bank's registers they copy.
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    logic          busy;
    logic          read;
    logic          rows;
    logic [AW-1:0] rd_addr;
    logic [AW-1:0] wr_addr;
    logic          ram_en;
    logic          ram_we;
    logic [AW-1:0] ram_addr;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy    <= 1'b0;
        rows    <= 1'b0;
        rd_addr <= '0;
        wr_addr <= '0;
      end else begin
        if (rd_start) begin
          busy    <= 1'b1;
          rd_addr <= rd_start_addr;
        end else if (rd_last) begin
          busy <= 1'b0;
        end else if (busy) begin
          rd_addr <= rd_addr + 1'b1;
        end
        if (wr_start) begin
          rows    <= 1'b1;
          wr_addr <= wr_start_addr;
        end else if (wr_fire) begin
          wr_addr <= wr_addr + 1'b1;
          if (wr_done) begin
            rows <= 1'b0;
          end
        end
      end
    end

    if (READ_FLAG) begin : g_flag
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read <= 1'b0;
        end else if (rd_start) begin
          read <= rd_start_read;
        end else if (rd_last) begin
          read <= 1'b0;
        end
      end
    end else begin : g_busy
      assign read = busy;
    end

    assign ram_we   = wr_valid && rows && !busy;
    assign ram_en   = read || ram_we;
    assign ram_addr = busy ? rd_addr : wr_addr;

    olm_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(SLICE_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(wdata[SLICE_W*s+:SLICE_W]),
        .rdata(rdata[SLICE_W*s+:SLICE_W])
    );
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  for (genvar s = 0; s < SLICES; s++) begin : g_check
    a_read_in_busy :
    assert property (@(posedge clk) disable iff (!rst_n) g_slice[s].read |-> g_slice[s].busy);
    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) wr_start |-> !g_slice[s].rows);
  end
`endif
`endif

endmodule
