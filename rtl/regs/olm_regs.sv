module olm_regs
  import olm_pkg::*;
  import olm_regs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type control_t = olm_pkg::ctrl_t,
    parameter type wr_t = olm_pkg::alloc_wr_t,
    parameter type ing_evt_t = olm_pkg::ing_evt_t,
    parameter type seq_evt_t = olm_pkg::seq_evt_t,
    parameter type ulap_evt_t = olm_pkg::ulap_evt_t,
    parameter type sw_evt_t = olm_pkg::dl_sw_evt_t
) (
    input  logic                                   clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // word addressing, and the protection type is not decoded
    input  logic                     [       11:0] paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     [       31:0] pwdata,
    input  logic                     [        3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     [        2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     [       31:0] prdata,
    output logic                                   pready,
    output logic                                   pslverr,
    output control_t                               ctrl,
    output logic                                   soft_rst,
    output logic                                   alloc_wr_valid,
    output wr_t                                    alloc_wr,
    output logic                                   alloc_arm,
    input  logic                                   alloc_armed,
    input  logic                                   alloc_busy,
    output logic                                   alloc_rd_valid,
    output wr_t                                    alloc_rd,
    input  logic                     [       31:0] alloc_rd_data,
    input  logic                                   alloc_carry,
    input  logic                                   alloc_swap,
    input  ing_evt_t                               ing_evt,
    input  seq_evt_t                               seq_evt,
    input  ulap_evt_t                              ulap_evt,
    input  olm_cfg#(CFG)::dlap_evt_t               dlap_evt,
    input  logic                                   ws_ul_timeout,
    input  logic                     [GROUP_W-1:0] ws_ul_timeout_group,
    input  sw_evt_t                                dl_sw_evt,
    output logic                                   irq
);

  localparam sizes_t SZ = olm_sizes(CFG);

  // register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_HWCFG = 12'h008;
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_PIVOT = 12'h014;
  localparam logic [11:0] ADDR_HOLD_TIMEOUT = 12'h018;
  localparam logic [11:0] ADDR_DL_INFLIGHT = 12'h01C;
  localparam logic [11:0] ADDR_DL_POWER = 12'h020;
  localparam logic [11:0] ADDR_DL_SWITCH = 12'h024;
  localparam logic [11:0] ADDR_LLR_CLIP = 12'h028;
  localparam logic [11:0] ADDR_STATUS = 12'h030;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h034;
  localparam logic [11:0] ADDR_IRQ_PENDING = 12'h038;
  localparam logic [11:0] ADDR_ALLOC_CTRL = 12'h040;
  localparam logic [11:0] ADDR_CE_DROP_INFO = 12'h050;
  localparam logic [11:0] ADDR_PIVOT_INFO = 12'h054;
  localparam logic [11:0] ADDR_TIMEOUT_INFO = 12'h058;
  localparam logic [11:0] ADDR_FIFO_FIRST = 12'h060;
  localparam logic [11:0] ADDR_FIFO_LAST = 12'h064;
  localparam logic [11:0] ADDR_WLAT_MAX = 12'h068;
  localparam logic [11:0] ADDR_WLAT_DL_MAX = 12'h06C;
  localparam logic [11:0] ADDR_DL_OV_INFO = 12'h070;
  localparam logic [11:0] ADDR_DL_FIFO_FIRST = 12'h074;
  localparam logic [11:0] ADDR_DL_FIFO_LAST = 12'h078;
  localparam logic [11:0] ADDR_COUNT_BASE = 12'h100;
  localparam logic [11:0] ADDR_CE_COUNT_BASE = 12'h140;
  localparam logic [11:0] ADDR_DL_CE_COUNT_BASE = 12'h160;
  localparam logic [11:0] ADDR_DL_COUNT_BASE = 12'h180;
  localparam logic [11:0] ADDR_WINDOW = 12'h400;

  localparam logic [31:0] ID_VALUE = 32'h4F4C_4D49;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0100;
  localparam logic [31:0] HWCFG_VALUE = {
    8'(SZ.num_job), 8'(SZ.max_group), 8'(SZ.num_layer), 8'(SZ.num_ant)
  };

  localparam int unsigned WINDOW_BYTES = 16 * SZ.max_group;
  localparam int unsigned SOFT_RST_CYCLES = 16;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned SOFT_CNT_W = $clog2(SOFT_RST_CYCLES + SYNC_STAGES + 1);
  localparam int unsigned DL_SWITCH_MAX = SYM_PER_SLOT;


  // APB: one wait state, read data are sampled in it
  logic        access;
  logic        stall;
  logic        wait_cycle;
  logic        done;
  logic        write;
  logic [31:0] wmask;
  logic        pready_q;
  logic        err_q;
  logic        window_q;
  logic [31:0] rdata_q;

  assign access     = psel && penable;
  assign wait_cycle = access && !pready_q && !stall;
  assign done       = access && pready_q;
  assign write      = done && pwrite && !err_q;
  assign wmask      = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // address decode
  logic [           11:0] addr;
  logic [           11:0] window_offset;
  logic                   in_window;
  logic                   in_counters;
  logic                   in_ce_counters;
  logic                   in_dl_ce_counters;
  logic                   in_dl_counters;
  logic                   in_any_counter;
  logic [           11:0] count_offset;
  logic [           11:0] ce_count_offset;
  logic [           11:0] dl_ce_count_offset;
  logic [           11:0] dl_count_offset;
  logic [COUNT_IDX_W-1:0] count_index;
  logic                   mapped;

  assign addr = {paddr[11:2], 2'b00};
  assign window_offset = addr - ADDR_WINDOW;
  assign in_window = (addr >= ADDR_WINDOW) && (32'(window_offset) < WINDOW_BYTES);
  assign count_offset = addr - ADDR_COUNT_BASE;
  assign ce_count_offset = addr - ADDR_CE_COUNT_BASE;
  assign in_counters = (addr >= ADDR_COUNT_BASE) && (32'(count_offset) < 4 * CNT_CE_BASE);
  assign in_ce_counters = (addr >= ADDR_CE_COUNT_BASE) && (32'(ce_count_offset) < 4 * NUM_CE_CAUSE);
  assign dl_ce_count_offset = addr - ADDR_DL_CE_COUNT_BASE;
  assign in_dl_ce_counters = (addr >= ADDR_DL_CE_COUNT_BASE) &&
                             (32'(dl_ce_count_offset) < 4 * NUM_CE_CAUSE);
  assign dl_count_offset = addr - ADDR_DL_COUNT_BASE;
  assign in_dl_counters = (addr >= ADDR_DL_COUNT_BASE) && (32'(dl_count_offset) < 4 * NUM_DL_COUNT);
  assign in_any_counter = in_counters || in_ce_counters || in_dl_ce_counters || in_dl_counters;

  always_comb begin
    if (in_ce_counters) begin
      count_index = COUNT_IDX_W'(CNT_CE_BASE + 32'(ce_count_offset[11:2]));
    end else if (in_dl_ce_counters) begin
      count_index = COUNT_IDX_W'(CNT_DL_CE_BASE + 32'(dl_ce_count_offset[11:2]));
    end else if (in_dl_counters) begin
      count_index = COUNT_IDX_W'(CNT_DL_FRAMING + 32'(dl_count_offset[11:2]));
    end else begin
      count_index = COUNT_IDX_W'(count_offset[11:2]);
    end
  end

  // The shadow copy starts at the edge that ends the swap cycle. Stalling from the swap pulse on
  // keeps pready registered while a shadow transfer still never completes during the copy.
  logic shadow_xfer;

  assign shadow_xfer = in_window || (pwrite && (addr == ADDR_ALLOC_CTRL));
  assign stall       = shadow_xfer && (alloc_busy || alloc_swap);

  always_comb begin
    case (addr)
      ADDR_ID, ADDR_VERSION, ADDR_HWCFG, ADDR_CTRL, ADDR_PIVOT, ADDR_HOLD_TIMEOUT,
      ADDR_DL_INFLIGHT, ADDR_DL_POWER, ADDR_DL_SWITCH, ADDR_LLR_CLIP, ADDR_STATUS, ADDR_IRQ_EN,
      ADDR_IRQ_PENDING,
      ADDR_ALLOC_CTRL, ADDR_CE_DROP_INFO, ADDR_PIVOT_INFO, ADDR_TIMEOUT_INFO, ADDR_FIFO_FIRST,
      ADDR_FIFO_LAST, ADDR_WLAT_MAX, ADDR_WLAT_DL_MAX, ADDR_DL_OV_INFO, ADDR_DL_FIFO_FIRST,
      ADDR_DL_FIFO_LAST:
      mapped = 1'b1;
      default: mapped = in_window || in_any_counter;
    endcase
  end

  // storage
  logic                  enable;
  logic [     PRB_W-1:0] n_prb;
  logic [          23:0] pivot_thr;
  logic                  pivot_skip;
  logic [          23:0] hold_timeout;
  logic [           4:0] dl_inflight;
  logic [          15:0] dl_power;
  logic [     SYM_W-1:0] dl_switch;
  logic [LLR_CLIP_W-1:0] llr_clip;
  logic [SOFT_CNT_W-1:0] soft_count;
  logic [NUM_STATUS-1:0] status;
  logic [NUM_STATUS-1:0] irq_en;
  logic [           2:0] ce_info_cause;
  logic [   GROUP_W-1:0] ce_info_group;
  logic                  ce_info_dir;
  logic [   GROUP_W-1:0] pivot_info_group;
  logic                  pivot_info_dir;
  logic [   GROUP_W-1:0] timeout_info_group;
  logic [          31:0] fifo_first;
  logic [          31:0] fifo_last;
  logic [          15:0] wlat_max;
  logic [          15:0] wlat_dl_max;
  logic [          31:0] dl_ov_info;
  logic [          31:0] dl_fifo_first;
  logic [          31:0] dl_fifo_last;
  logic [          31:0] count              [NUM_COUNT];

  // read mux
  logic [          31:0] rd_value;

  always_comb begin
    rd_value = '0;
    case (addr)
      ADDR_ID:            rd_value = ID_VALUE;
      ADDR_VERSION:       rd_value = VERSION_VALUE;
      ADDR_HWCFG:         rd_value = HWCFG_VALUE;
      ADDR_CTRL: begin
        rd_value[0]     = enable;
        rd_value[1]     = soft_count != '0;
        rd_value[24:16] = n_prb;
      end
      ADDR_PIVOT: begin
        rd_value[23:0] = pivot_thr;
        rd_value[31]   = pivot_skip;
      end
      ADDR_HOLD_TIMEOUT:  rd_value[23:0] = hold_timeout;
      ADDR_DL_INFLIGHT:   rd_value[4:0] = dl_inflight;
      ADDR_DL_POWER:      rd_value[15:0] = dl_power;
      ADDR_DL_SWITCH:     rd_value[SYM_W-1:0] = dl_switch;
      ADDR_LLR_CLIP:      rd_value[LLR_CLIP_W-1:0] = llr_clip;
      ADDR_STATUS:        rd_value[NUM_STATUS-1:0] = status;
      ADDR_IRQ_EN:        rd_value[NUM_STATUS-1:0] = irq_en;
      ADDR_IRQ_PENDING:   rd_value[NUM_STATUS-1:0] = status & irq_en;
      ADDR_ALLOC_CTRL:    rd_value[0] = alloc_armed;
      ADDR_CE_DROP_INFO: begin
        rd_value[2:0]  = ce_info_cause;
        rd_value[14:8] = ce_info_group;
        rd_value[15]   = ce_info_dir;
      end
      ADDR_PIVOT_INFO: begin
        rd_value[6:0] = pivot_info_group;
        rd_value[15]  = pivot_info_dir;
      end
      ADDR_TIMEOUT_INFO:  rd_value[6:0] = timeout_info_group;
      ADDR_FIFO_FIRST:    rd_value = fifo_first;
      ADDR_FIFO_LAST:     rd_value = fifo_last;
      ADDR_WLAT_MAX:      rd_value[15:0] = wlat_max;
      ADDR_WLAT_DL_MAX:   rd_value[15:0] = wlat_dl_max;
      ADDR_DL_OV_INFO:    rd_value = dl_ov_info;
      ADDR_DL_FIFO_FIRST: rd_value = dl_fifo_first;
      ADDR_DL_FIFO_LAST:  rd_value = dl_fifo_last;
      default: begin
        if (in_any_counter) begin
          rd_value = count[count_index];
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
      err_q    <= 1'b0;
      window_q <= 1'b0;
      rdata_q  <= '0;
    end else begin
      pready_q <= wait_cycle;
      if (wait_cycle) begin
        err_q    <= !mapped;
        window_q <= in_window;
        rdata_q  <= rd_value;
      end
    end
  end

  assign pready         = pready_q;
  assign pslverr        = pready_q && err_q;
  assign prdata         = window_q ? alloc_rd_data : rdata_q;

  // allocation window, a write merges its strobes into the word read in the wait cycle
  assign alloc_rd_valid = wait_cycle && in_window;
  assign alloc_wr_valid = write && window_q;
  assign alloc_arm      = write && (addr == ADDR_ALLOC_CTRL) && pstrb[0] && pwdata[0];

  always_comb begin
    alloc_rd       = '0;
    alloc_rd.group = window_offset[10:4];
    alloc_rd.word  = window_offset[3:2];
    alloc_wr       = alloc_rd;
    alloc_wr.data  = (pwdata & wmask) | (alloc_rd_data & ~wmask);
  end

  // control registers, bytes without a strobe keep their value
  // verilator lint_off UNUSEDSIGNAL
  // each register takes only its own fields
  logic [31:0] merged;
  // verilator lint_on UNUSEDSIGNAL
  logic [PRB_W-1:0] n_prb_wr;
  logic [SYM_W-1:0] dl_switch_wr;

  assign merged       = (pwdata & wmask) | (rd_value & ~wmask);
  assign n_prb_wr     = merged[16+:PRB_W];
  assign dl_switch_wr = merged[SYM_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable       <= 1'b0;
      n_prb        <= PRB_W'(CFG.max_prb);
      pivot_thr    <= PIVOT_THR_RESET;
      pivot_skip   <= 1'b0;
      hold_timeout <= 24'h00_8000;
      dl_inflight  <= 5'(CFG.dl_inflight_default);
      dl_power     <= 16'h8400;
      dl_switch    <= DL_SWITCH_RESET;
      llr_clip     <= LLR_CLIP_RESET;
      irq_en       <= '0;
    end else if (write) begin
      case (addr)
        ADDR_CTRL: begin
          enable <= merged[0];
          if ((n_prb_wr != '0) && (32'(n_prb_wr) <= CFG.max_prb)) begin
            n_prb <= n_prb_wr;
          end
        end
        ADDR_PIVOT: begin
          pivot_thr  <= merged[23:0];
          pivot_skip <= merged[31];
        end
        ADDR_HOLD_TIMEOUT: hold_timeout <= merged[23:0];
        ADDR_DL_INFLIGHT: begin
          dl_inflight <= (32'(merged[4:0]) > SZ.num_job) ? 5'(SZ.num_job) : merged[4:0];
        end
        ADDR_DL_POWER: dl_power <= merged[15:0];
        ADDR_DL_SWITCH: begin
          if ((dl_switch_wr != '0) && (32'(dl_switch_wr) <= DL_SWITCH_MAX)) begin
            dl_switch <= dl_switch_wr;
          end
        end
        ADDR_LLR_CLIP: llr_clip <= merged[LLR_CLIP_W-1:0];
        ADDR_IRQ_EN: irq_en <= merged[NUM_STATUS-1:0];
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    ctrl              = '0;
    ctrl.enable       = enable;
    ctrl.n_prb        = n_prb;
    ctrl.pivot_thr    = pivot_thr;
    ctrl.pivot_skip   = pivot_skip;
    ctrl.hold_timeout = hold_timeout;
    ctrl.dl_inflight  = dl_inflight;
    ctrl.dl_power     = dl_power;
    ctrl.dl_switch    = dl_switch;
    ctrl.llr_clip     = llr_clip;
  end

  // soft reset: a pulse of SOFT_RST_CYCLES, the bit reads 1 until the synchronizer releases
  logic soft_start;

  assign soft_start = write && (addr == ADDR_CTRL) && pstrb[0] && pwdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_count <= '0;
      soft_rst   <= 1'b0;
    end else if (soft_start) begin
      soft_count <= SOFT_CNT_W'(SOFT_RST_CYCLES + SYNC_STAGES);
      soft_rst   <= 1'b1;
    end else if (soft_count != '0) begin
      soft_count <= soft_count - 1'b1;
      soft_rst   <= 32'(soft_count) > SYNC_STAGES + 1;
    end
  end

  // events, status and counters
  logic [NUM_STATUS-1:0] status_clear;
  logic [ NUM_COUNT-1:0] count_clear;
  logic                  wlat_clear;
  logic                  wlat_dl_clear;

  assign status_clear = (write && (addr == ADDR_STATUS)) ? (pwdata[NUM_STATUS-1:0] &
                                                            wmask[NUM_STATUS-1:0]) : '0;
  assign wlat_clear = write && (addr == ADDR_WLAT_MAX) && (pstrb != '0);
  assign wlat_dl_clear = write && (addr == ADDR_WLAT_DL_MAX) && (pstrb != '0);

  always_comb begin
    for (int unsigned i = 0; i < NUM_COUNT; i++) begin
      count_clear[i] = write && in_any_counter && (pstrb != '0) && (32'(count_index) == i);
    end
  end

  // The datapath is reset from the edge that ends the soft reset write, so its events of that
  // cycle are dropped with it. The input checks of earlier beats are still reported.
  ing_evt_t                  ing_evt_kept;
  seq_evt_t                  seq_evt_kept;
  ulap_evt_t                 ulap_evt_kept;
  olm_cfg #(CFG)::dlap_evt_t dlap_evt_kept;
  logic                      ws_ul_timeout_kept;
  sw_evt_t                   dl_sw_evt_kept;

  always_comb begin
    ing_evt_kept       = ing_evt;
    seq_evt_kept       = seq_evt;
    ulap_evt_kept      = ulap_evt;
    dlap_evt_kept      = dlap_evt;
    ws_ul_timeout_kept = ws_ul_timeout;
    dl_sw_evt_kept     = dl_sw_evt;
    if (soft_start) begin
      ing_evt_kept.ce_drop      = 1'b0;
      ing_evt_kept.kbest_accept = 1'b0;
      ing_evt_kept.kbest_linear = 1'b0;
      seq_evt_kept              = '0;
      ulap_evt_kept             = '0;
      dlap_evt_kept             = '0;
      ws_ul_timeout_kept        = 1'b0;
      dl_sw_evt_kept            = '0;
    end
  end

  olm_regs_events #(
      .CFG       (CFG),
      .ing_evt_t (ing_evt_t),
      .seq_evt_t (seq_evt_t),
      .ulap_evt_t(ulap_evt_t),
      .sw_evt_t  (sw_evt_t)
  ) u_events (
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_evt            (ing_evt_kept),
      .seq_evt            (seq_evt_kept),
      .ulap_evt           (ulap_evt_kept),
      .dlap_evt           (dlap_evt_kept),
      .ws_ul_timeout      (ws_ul_timeout_kept),
      .ws_ul_timeout_group(ws_ul_timeout_group),
      .dl_sw_evt          (dl_sw_evt_kept),
      .alloc_swap         (alloc_swap),
      .alloc_carry        (alloc_carry),
      .status_clear       (status_clear),
      .count_clear        (count_clear),
      .wlat_clear         (wlat_clear),
      .wlat_dl_clear      (wlat_dl_clear),
      .irq_en             (irq_en),
      .status             (status),
      .irq                (irq),
      .ce_info_cause      (ce_info_cause),
      .ce_info_group      (ce_info_group),
      .ce_info_dir        (ce_info_dir),
      .pivot_info_group   (pivot_info_group),
      .pivot_info_dir     (pivot_info_dir),
      .timeout_info_group (timeout_info_group),
      .fifo_first         (fifo_first),
      .fifo_last          (fifo_last),
      .dl_ov_info         (dl_ov_info),
      .dl_fifo_first      (dl_fifo_first),
      .dl_fifo_last       (dl_fifo_last),
      .wlat_max           (wlat_max),
      .wlat_dl_max        (wlat_dl_max),
      .count              (count)
  );

`ifndef SYNTHESIS
  a_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> $past(wait_cycle));
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ));
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !$past(psel) |-> !penable);
  a_prb_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (n_prb != '0) && (32'(n_prb) <= CFG.max_prb));
  a_window_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_rd_valid |-> (32'(alloc_rd.group) < SZ.max_group));
  a_shadow_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_rd_valid || alloc_wr_valid || alloc_arm |-> !alloc_busy);
  a_no_completion_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_busy && stall |-> !pready);
  a_dl_switch_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dl_switch != '0) && (32'(dl_switch) <= DL_SWITCH_MAX));
  a_soft_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |-> (soft_count != '0));
`endif

endmodule
