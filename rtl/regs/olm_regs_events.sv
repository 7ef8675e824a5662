module olm_regs_events
  import olm_pkg::*;
  import olm_regs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type ing_evt_t = olm_pkg::ing_evt_t,
    parameter type seq_evt_t = olm_pkg::seq_evt_t,
    parameter type ulap_evt_t = olm_pkg::ulap_evt_t,
    parameter type sw_evt_t = olm_pkg::dl_sw_evt_t
) (
    input  logic                                      clk,
    // the assertions sample the asynchronous reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                      rst_n,
    // verilator lint_on SYNCASYNCNET
    input  ing_evt_t                                  ing_evt,
    // verilator lint_off UNUSEDSIGNAL
    // publication timeouts are taken from the store
    input  seq_evt_t                                  seq_evt,
    // verilator lint_on UNUSEDSIGNAL
    input  ulap_evt_t                                 ulap_evt,
    input  olm_cfg#(CFG)::dlap_evt_t                  dlap_evt,
    input  logic                                      ws_ul_timeout,
    input  logic                     [   GROUP_W-1:0] ws_ul_timeout_group,
    input  sw_evt_t                                   dl_sw_evt,
    input  logic                                      alloc_swap,
    input  logic                                      alloc_carry,
    input  logic                     [NUM_STATUS-1:0] status_clear,
    input  logic                     [ NUM_COUNT-1:0] count_clear,
    input  logic                                      wlat_clear,
    input  logic                                      wlat_dl_clear,
    input  logic                     [NUM_STATUS-1:0] irq_en,
    output logic                     [NUM_STATUS-1:0] status,
    output logic                                      irq,
    output logic                     [           2:0] ce_info_cause,
    output logic                     [   GROUP_W-1:0] ce_info_group,
    output logic                                      ce_info_dir,
    output logic                     [   GROUP_W-1:0] pivot_info_group,
    output logic                                      pivot_info_dir,
    output logic                     [   GROUP_W-1:0] timeout_info_group,
    output logic                     [          31:0] fifo_first,
    output logic                     [          31:0] fifo_last,
    output logic                     [          31:0] dl_ov_info,
    output logic                     [          31:0] dl_fifo_first,
    output logic                     [          31:0] dl_fifo_last,
    output logic                     [          15:0] wlat_max,
    output logic                     [          15:0] wlat_dl_max,
    output logic                     [          31:0] count              [NUM_COUNT]
);

  localparam sizes_t SZ = olm_sizes(CFG);
  // an increment holds every saturation count of a beat
  localparam int unsigned UL_SAT_W = $bits(ulap_evt.sat_count);
  localparam int unsigned INC_W = (UL_SAT_W > SZ.dl_sat_count_w) ? UL_SAT_W : SZ.dl_sat_count_w;

  // events
  logic                  retire_ul;
  logic                  retire_dl;
  logic                  pivot_evt;
  logic                  ce_drop_ul;
  logic                  ce_drop_dl;
  logic [NUM_STATUS-1:0] status_set;
  logic [          31:0] fifo_pos;
  logic [          31:0] dl_fifo_pos;
  logic [          31:0] dl_ov_pos;

  assign retire_ul = seq_evt.retire && (seq_evt.dir == DIR_UL);
  assign retire_dl = seq_evt.retire && (seq_evt.dir == DIR_DL);
  assign pivot_evt = seq_evt.retire && seq_evt.pivot;
  assign ce_drop_ul = ing_evt.ce_drop && (ing_evt.ce_dir == DIR_UL);
  assign ce_drop_dl = ing_evt.ce_drop && (ing_evt.ce_dir == DIR_DL);
  assign fifo_pos = {ulap_evt.drop_subc, ulap_evt.drop_symbol, ulap_evt.drop_slot};
  assign dl_fifo_pos = {dlap_evt.drop_subc, dlap_evt.drop_symbol, dlap_evt.drop_slot};
  assign dl_ov_pos = {ing_evt.dl_ov_subc, ing_evt.dl_ov_symbol, ing_evt.dl_ov_slot};

  always_comb begin
    status_set                  = '0;
    status_set[ST_UL_DROP]      = ing_evt.ul_drop;
    status_set[ST_UL_FRAMING]   = ing_evt.ul_framing;
    status_set[ST_UL_LENGTH]    = ing_evt.ul_length;
    status_set[ST_UL_LONE]      = ing_evt.ul_lone;
    status_set[ST_CE_DROP]      = ing_evt.ce_drop;
    status_set[ST_DL_DROP]      = ing_evt.dl_drop;
    status_set[ST_MISSING]      = ulap_evt.missing;
    status_set[ST_PIVOT]        = pivot_evt;
    status_set[ST_TIMEOUT]      = ws_ul_timeout;
    status_set[ST_FIFO_DROP]    = ulap_evt.fifo_drop;
    status_set[ST_UL_SAT]       = ulap_evt.sat_count != '0;
    status_set[ST_CARRY]        = alloc_carry;
    status_set[ST_SLOT]         = alloc_swap || alloc_carry;
    status_set[ST_DL_FRAMING]   = ing_evt.dl_framing;
    status_set[ST_DL_OVERFLOW]  = ing_evt.dl_overflow;
    status_set[ST_DL_MISSING]   = dlap_evt.missing;
    status_set[ST_DL_FIFO_DROP] = dlap_evt.fifo_drop;
    status_set[ST_DL_SAT]       = dlap_evt.sat_count != '0;
    status_set[ST_KBEST_LINEAR] = ing_evt.kbest_linear;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status             <= '0;
      irq                <= 1'b0;
      ce_info_cause      <= '0;
      ce_info_group      <= '0;
      ce_info_dir        <= 1'b0;
      pivot_info_group   <= '0;
      pivot_info_dir     <= 1'b0;
      timeout_info_group <= '0;
      fifo_first         <= '0;
      fifo_last          <= '0;
      dl_ov_info         <= '0;
      dl_fifo_first      <= '0;
      dl_fifo_last       <= '0;
    end else begin
      status <= (status & ~status_clear) | status_set;
      irq    <= |(status & irq_en);
      if (ing_evt.ce_drop) begin
        ce_info_cause <= ing_evt.ce_cause;
        ce_info_group <= ing_evt.ce_group;
        ce_info_dir   <= ing_evt.ce_dir;
      end
      if (pivot_evt) begin
        pivot_info_group <= seq_evt.group;
        pivot_info_dir   <= seq_evt.dir;
      end
      if (ws_ul_timeout) begin
        timeout_info_group <= ws_ul_timeout_group;
      end
      if (ulap_evt.fifo_drop) begin
        if (!status[ST_FIFO_DROP] || status_clear[ST_FIFO_DROP]) begin
          fifo_first <= fifo_pos;
        end
        fifo_last <= fifo_pos;
      end
      if (ing_evt.dl_overflow) begin
        dl_ov_info <= dl_ov_pos;
      end
      if (dlap_evt.fifo_drop) begin
        if (!status[ST_DL_FIFO_DROP] || status_clear[ST_DL_FIFO_DROP]) begin
          dl_fifo_first <= dl_fifo_pos;
        end
        dl_fifo_last <= dl_fifo_pos;
      end
    end
  end

  // event counters, they stop at all ones, and a clear keeps the increment of its cycle
  logic [INC_W-1:0] count_inc[NUM_COUNT];
  logic [   32-1:0] count_sum[NUM_COUNT];
  logic             count_top[NUM_COUNT];

  always_comb begin
    for (int unsigned i = 0; i < NUM_COUNT; i++) begin
      count_inc[i] = '0;
    end
    count_inc[CNT_UL_DROP]    = INC_W'(ing_evt.ul_drop);
    count_inc[CNT_UL_FRAMING] = INC_W'(ing_evt.ul_framing);
    count_inc[CNT_UL_LENGTH]  = INC_W'(ing_evt.ul_length);
    count_inc[CNT_UL_LONE]    = INC_W'(ing_evt.ul_lone);
    count_inc[CNT_DL_DROP]    = INC_W'(ing_evt.dl_drop);
    count_inc[CNT_MISSING]    = INC_W'(ulap_evt.missing);
    count_inc[CNT_UL_SAT]     = INC_W'(ulap_evt.sat_count);
    count_inc[CNT_FIFO_DROP]  = INC_W'(ulap_evt.fifo_drop);
    count_inc[CNT_PIVOT]      = INC_W'(pivot_evt);
    count_inc[CNT_TIMEOUT]    = INC_W'(ws_ul_timeout);
    count_inc[CNT_SWAP]       = INC_W'(alloc_swap);
    count_inc[CNT_CARRY]      = INC_W'(alloc_carry);
    count_inc[CNT_RETIRE_UL]  = INC_W'(retire_ul);
    count_inc[CNT_RETIRE_DL]  = INC_W'(retire_dl);
    for (int unsigned c = 0; c < NUM_CE_CAUSE; c++) begin
      count_inc[CNT_CE_BASE+c] = INC_W'(ce_drop_ul && (32'(ing_evt.ce_cause) == c));
      count_inc[CNT_DL_CE_BASE+c] = INC_W'(ce_drop_dl && (32'(ing_evt.ce_cause) == c));
    end
    count_inc[CNT_DL_FRAMING]   = INC_W'(ing_evt.dl_framing);
    count_inc[CNT_DL_OVERFLOW]  = INC_W'(ing_evt.dl_overflow);
    count_inc[CNT_DL_MISSING]   = INC_W'(dlap_evt.missing);
    count_inc[CNT_DL_SAT]       = INC_W'(dlap_evt.sat_count);
    count_inc[CNT_DL_FIFO_DROP] = INC_W'(dlap_evt.fifo_drop);
    count_inc[CNT_DL_PROMOTE]   = INC_W'(dl_sw_evt.promote);
    count_inc[CNT_DL_CANCEL]    = INC_W'(dl_sw_evt.cancel);
    count_inc[CNT_KBEST]        = INC_W'(ing_evt.kbest_accept);
    count_inc[CNT_KBEST_LINEAR] = INC_W'(ing_evt.kbest_linear);
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_COUNT; i++) begin
      {count_top[i], count_sum[i]} = 33'(count[i]) + 33'(count_inc[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NUM_COUNT; i++) begin
        count[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NUM_COUNT; i++) begin
        if (count_clear[i]) begin
          count[i] <= 32'(count_inc[i]);
        end else begin
          count[i] <= count_top[i] ? '1 : count_sum[i];
        end
      end
    end
  end

  // largest weight latency per direction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlat_max <= '0;
    end else if (wlat_clear) begin
      wlat_max <= retire_ul ? seq_evt.latency : '0;
    end else if (retire_ul && (seq_evt.latency > wlat_max)) begin
      wlat_max <= seq_evt.latency;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlat_dl_max <= '0;
    end else if (wlat_dl_clear) begin
      wlat_dl_max <= retire_dl ? seq_evt.latency : '0;
    end else if (retire_dl && (seq_evt.latency > wlat_dl_max)) begin
      wlat_dl_max <= seq_evt.latency;
    end
  end

`ifndef SYNTHESIS
  a_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) |status_set |=> ((status & $past(
      status_set
  )) == $past(
      status_set
  )));
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |($past(status) & $past(irq_en)));
`endif

endmodule
