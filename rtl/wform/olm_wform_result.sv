module olm_wform_result
  import olm_pkg::*;
  import olm_wform_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam sizes_t SZ = olm_sizes(CFG),
    localparam wform_sizes_t WZ = olm_wform_sizes(CFG),
    localparam int unsigned ROW_AW = $clog2(SZ.num_layer)
) (
    input logic clk,
    input logic rst_n,

    // allocation at compute start, with the FORM command
    output logic                      alloc_ready,
    output logic                      alloc_rbuf,
    input  logic                      alloc,
    input  olm_cfg#(CFG)::wform_cmd_t alloc_cmd,

    input logic                                        wr_valid,
    input logic                                        wr_rbuf,
    input logic                      [     ROW_AW-1:0] wr_row,
    input logic                      [SZ.ws_row_w-1:0] wr_data,
    input logic                                        rec_done,
    input logic                                        rec_done_rbuf,
    input olm_cfg#(CFG)::kbest_rec_t                   rec          [NUM_BUF],
    input logic                                        side_valid,
    input logic                                        side_rbuf,
    input logic                      [     ROW_AW-1:0] side_row,
    input side_entry_t                                 side_entry,

    // end of a formed group, with the downlink power scale
    input logic         form_done,
    input logic         form_done_rbuf,
    input logic         scale_valid,
    input power_scale_t scale,

    // COMMIT and DISCARD, oldest formed group first
    input  logic    retire_valid,
    output logic    retire_ready,
    input  olm_wform_cfg#(CFG)::retire_t retire_cmd,

    output logic rsp_valid,
    input logic rsp_ready,
    output olm_cfg#(CFG)::wform_rsp_t rsp,

    output logic                       cm_hdr_valid,
    input  logic                       cm_hdr_ready,
    output commit_hdr_t                cm_hdr,
    output logic                       cm_row_valid,
    input  logic                       cm_row_ready,
    output olm_cfg#(CFG)::commit_row_t cm_row,
    input  logic                       cm_done_valid,
    input  commit_status_e             cm_done_status,
    output logic                       dl_cm_hdr_valid,
    input  logic                       dl_cm_hdr_ready,
    output commit_hdr_t                dl_cm_hdr,
    output logic                       dl_cm_row_valid,
    input  logic                       dl_cm_row_ready,
    output olm_cfg#(CFG)::commit_row_t dl_cm_row,
    input  logic                       dl_cm_done_valid,
    input  commit_status_e             dl_cm_done_status
);

  localparam int unsigned RAM_AW = $clog2(NUM_BUF * SZ.num_layer);
  localparam int unsigned SLICE_W = WZ.slice_w;
  localparam int unsigned SLICES = SZ.num_ant / WZ.slice_ant;

  typedef olm_cfg#(CFG)::wform_cmd_t cmd_t;
  typedef olm_cfg#(CFG)::wform_rsp_t rsp_t;
  typedef olm_cfg#(CFG)::commit_row_t commit_row_t;
  typedef olm_cfg#(CFG)::ul_side_row_t ul_side_row_t;
  typedef olm_cfg#(CFG)::dl_side_row_t dl_side_row_t;
  localparam int unsigned RSP_CW = $clog2(NUM_BUF + 1);
  localparam int unsigned REC_W = $bits(olm_cfg#(CFG)::kbest_rec_t);
  localparam int unsigned UL_LAST = SZ.ul_ws_rows_per_slot - 1;
  localparam bit REC_OWN_ROW = SZ.ws_rec_row != SZ.ws_side_row;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_HDR,
    COMMIT_ROWS,
    COMMIT_WAIT
  } commit_state_e;

  logic         [NUM_BUF-1:0] busy;
  logic         [NUM_BUF-1:0] formed;
  cmd_t                       buf_cmd [NUM_BUF];
  side_entry_t                side_mem[NUM_BUF] [SZ.num_layer];
  power_scale_t               dl_scale[NUM_BUF];
  logic                       head;

  assign alloc_ready = !busy[alloc_rbuf];

  // The allocation is registered here and the buffer is marked busy one cycle late, because the
  // start decision would otherwise fan out to every command bit. The next allocation is at least
  // one group of rows away.
  logic [NUM_BUF-1:0] alloc_write;
  cmd_t               alloc_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_write <= '0;
    end else begin
      for (int b = 0; b < NUM_BUF; b++) begin
        alloc_write[b] <= alloc && alloc_rbuf == 1'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    alloc_cmd_q <= alloc_cmd;
  end

  // weight rows, in slices of WZ.slice_ant antennas
  logic                       head_next;
  logic [SZ.ws_row_idx_w-1:0] read_row;
  logic [SZ.ws_row_idx_w-1:0] read_row_next;
  logic                       read_next;
  logic [    SZ.ws_row_w-1:0] ram_rdata;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    logic              ram_re;
    logic [RAM_AW-1:0] ram_raddr;

    // Every slice has its own copy of the read enable and address, loaded from the next state of
    // head and read_row, because one register would reach the pins of every macro of the row.
    // The keep attribute stops the synthesis from merging the copies.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_re    <= 1'b0;
        ram_raddr <= '0;
      end else begin
        ram_re    <= read_next;
        ram_raddr <= {head_next, ROW_AW'(read_row_next)};
      end
    end

    olm_ram_1r1w #(
        .DEPTH(NUM_BUF * SZ.num_layer),
        .WIDTH(SLICE_W)
    ) u_rows (
        .clk  (clk),
        .we   (wr_valid),
        .waddr({wr_rbuf, wr_row}),
        .wdata(wr_data[SLICE_W*s+:SLICE_W]),
        .re   (ram_re),
        .raddr(ram_raddr),
        .rdata(ram_rdata[SLICE_W*s+:SLICE_W])
    );
  end

  always_ff @(posedge clk) begin
    if (side_valid) begin
      side_mem[side_rbuf][side_row] <= side_entry;
    end
    if (scale_valid) begin
      dl_scale[form_done_rbuf] <= scale;
    end
    for (int b = 0; b < NUM_BUF; b++) begin
      if (alloc_write[b]) begin
        buf_cmd[b] <= alloc_cmd_q;
      end
    end
  end

  // responses: FORM when formed, COMMIT and DISCARD from the retire engine
  logic              form_push;
  logic              form_push_ready;
  rsp_t              form_push_rsp;
  logic              form_rsp_valid;
  logic              form_rsp_ready;
  rsp_t              form_rsp;
  logic [RSP_CW-1:0] form_count;
  logic              end_push;
  logic              end_push_ready;
  rsp_t              end_push_rsp;
  logic              end_rsp_valid;
  logic              end_rsp_ready;
  rsp_t              end_rsp;
  logic [RSP_CW-1:0] end_count;

  assign form_push = form_done;

  always_comb begin
    form_push_rsp        = '0;
    form_push_rsp.rob    = buf_cmd[form_done_rbuf].rob;
    form_push_rsp.op     = WF_FORM;
    form_push_rsp.status = WF_OK;
  end

  olm_fifo #(
      .T    (rsp_t),
      .DEPTH(NUM_BUF)
  ) u_form_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (form_push),
      .in_ready (form_push_ready),
      .in_data  (form_push_rsp),
      .out_valid(form_rsp_valid),
      .out_ready(form_rsp_ready),
      .out_data (form_rsp),
      .count    (form_count)
  );

  olm_fifo #(
      .T    (rsp_t),
      .DEPTH(NUM_BUF)
  ) u_end_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_push),
      .in_ready (end_push_ready),
      .in_data  (end_push_rsp),
      .out_valid(end_rsp_valid),
      .out_ready(end_rsp_ready),
      .out_data (end_rsp),
      .count    (end_count)
  );

  // a response once offered is held, so the choice is frozen while it waits
  logic rsp_hold;
  logic rsp_hold_end;
  logic pick_end;

  assign pick_end       = rsp_hold ? rsp_hold_end : end_rsp_valid;
  assign rsp_valid      = pick_end ? end_rsp_valid : form_rsp_valid;
  assign rsp            = pick_end ? end_rsp : form_rsp;
  assign end_rsp_ready  = rsp_ready && pick_end;
  assign form_rsp_ready = rsp_ready && !pick_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_hold     <= 1'b0;
      rsp_hold_end <= 1'b0;
    end else begin
      rsp_hold     <= rsp_valid && !rsp_ready;
      rsp_hold_end <= pick_end;
    end
  end

  // retire engine, on the commit port of the group's direction
  commit_state_e                        state;
  logic                                 head_dir;
  logic                                 hdr_valid;
  logic                                 hdr_ready;
  logic                                 row_valid;
  logic                                 row_ready;
  logic                                 done_valid;
  commit_status_e                       done_status;
  commit_hdr_t                          hdr;
  commit_row_t                          row;
  logic           [SZ.ws_row_idx_w-1:0] row_index;
  logic                                 free_head;
  logic                                 start_commit;
  logic                                 do_discard;
  ul_side_row_t                         side_row_word;
  dl_side_row_t                         dl_side_row_word;
  logic           [    SZ.ws_row_w-1:0] ul_side_bits;
  logic           [    SZ.ws_row_w-1:0] rec_row_bits;
  logic           [SZ.ws_row_idx_w-1:0] last_row;

  assign head_dir = buf_cmd[head].dir;
  assign hdr_ready = head_dir ? dl_cm_hdr_ready : cm_hdr_ready;
  assign row_ready = head_dir ? dl_cm_row_ready : cm_row_ready;
  assign done_valid = head_dir ? dl_cm_done_valid : cm_done_valid;
  assign done_status = head_dir ? dl_cm_done_status : cm_done_status;

  assign cm_hdr_valid = hdr_valid && !head_dir;
  assign dl_cm_hdr_valid = hdr_valid && head_dir;
  assign cm_row_valid = row_valid && !head_dir;
  assign dl_cm_row_valid = row_valid && head_dir;
  assign cm_hdr = hdr;
  assign dl_cm_hdr = hdr;
  assign cm_row = row;
  assign dl_cm_row = row;

  assign start_commit = state == COMMIT_IDLE && retire_valid && retire_cmd.op == WF_COMMIT
                     && formed[head] && end_push_ready;
  assign do_discard   = state == COMMIT_IDLE && retire_valid && retire_cmd.op != WF_COMMIT
                     && formed[head] && end_push_ready;
  assign free_head = do_discard || (state == COMMIT_WAIT && done_valid);
  assign retire_ready = free_head;

  always_comb begin
    end_push_rsp     = '0;
    end_push_rsp.rob = retire_cmd.rob;
    end_push_rsp.op  = retire_cmd.op;
    if (do_discard) begin
      end_push_rsp.status = WF_DROPPED;
    end else begin
      end_push_rsp.status = (done_status == CM_PUBLISHED) ? WF_PUBLISHED : WF_TIMEOUT;
    end
  end

  assign end_push  = free_head;

  // header and rows
  assign hdr_valid = state == COMMIT_HDR;
  assign row_valid = state == COMMIT_ROWS;

  always_comb begin
    hdr          = '0;
    hdr.dir      = buf_cmd[head].dir;
    hdr.group    = buf_cmd[head].group;
    hdr.ver      = buf_cmd[head].ver;
    hdr.prev_ver = buf_cmd[head].prev_ver;
    hdr.slot     = buf_cmd[head].slot;
    hdr.symbol   = buf_cmd[head].symbol;
  end

  always_comb begin
    side_row_word = '0;
    side_row_word.grp.det =
        kbest_job(buf_cmd[head].dir, buf_cmd[head].det, buf_cmd[head].layers, SZ.kbest_layers);
    side_row_word.grp.pivot_flag = buf_cmd[head].pivot_flag;
    side_row_word.grp.layers = buf_cmd[head].layers;
    side_row_word.grp.group = buf_cmd[head].group;
    side_row_word.grp.pivot_mask = buf_cmd[head].pivot_mask;
    for (int k = 0; k < SZ.num_layer; k++) begin
      side_row_word.layer[k].shift = side_mem[head][k].shift;
      side_row_word.layer[k].scale = side_mem[head][k].scale;
      side_row_word.layer[k].gain  = side_mem[head][k].gain;
      side_row_word.layer[k].nvar  = side_mem[head][k].nvar;
    end
  end

  // the factor record, above the group word or in a row of its own
  always_comb begin
    ul_side_bits = side_row_word;
    rec_row_bits = '0;
    if (REC_OWN_ROW) begin
      rec_row_bits[SZ.ws_rec_lsb+:REC_W] = rec[head];
    end else begin
      ul_side_bits[SZ.ws_rec_lsb+:REC_W] = rec[head];
    end
  end

  always_comb begin
    dl_side_row_word                = '0;
    dl_side_row_word.grp.pivot_flag = buf_cmd[head].pivot_flag;
    dl_side_row_word.grp.layers     = buf_cmd[head].layers;
    dl_side_row_word.grp.group      = buf_cmd[head].group;
    dl_side_row_word.grp.pivot_mask = buf_cmd[head].pivot_mask;
    dl_side_row_word.grp.shift      = dl_scale[head].shift;
    dl_side_row_word.grp.scale      = dl_scale[head].scale;
  end

  // The row read runs one row ahead of the port, so that the macro address and read enable come
  // from registers and not from cm_row_ready. A row that is refused is held in the skid register,
  // and the read address stays on the next row until the held one is taken.
  logic                   skid_valid;
  logic [SZ.ws_row_w-1:0] skid_data;

  always_comb begin
    read_row_next = read_row;
    if (start_commit || (hdr_valid && !hdr_ready)) begin
      read_row_next = '0;
    end else if (hdr_valid || (row_valid && row_ready)) begin
      read_row_next = read_row + 1'b1;
    end
  end

  assign read_next = (start_commit || hdr_valid || row_valid)
                  && read_row_next < SZ.ws_row_idx_w'(SZ.num_layer);

  assign head_next = free_head ? !head : head;

  // read_row and head take the same next state as the address copies, and the keep attribute
  // stops the synthesis from merging them into one copy
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row   <= '0;
      skid_valid <= 1'b0;
    end else begin
      read_row   <= read_row_next;
      skid_valid <= row_valid && !row_ready;
    end
  end

  // loaded whenever it is not in use, so its enable does not depend on the port
  always_ff @(posedge clk) begin
    if (row_valid && !skid_valid) begin
      skid_data <= ram_rdata;
    end
  end

  assign last_row = head_dir ? SZ.ws_row_idx_w'(SZ.ws_side_row) : SZ.ws_row_idx_w'(UL_LAST);

  always_comb begin
    row      = '0;
    row.row  = row_index;
    row.last = row_index == last_row;
    if (row_index < SZ.ws_row_idx_w'(SZ.num_layer)) begin
      row.data = skid_valid ? skid_data : ram_rdata;
    end else if (row_index != SZ.ws_row_idx_w'(SZ.ws_side_row)) begin
      row.data = rec_row_bits;
    end else if (head_dir) begin
      row.data = dl_side_row_word;
    end else begin
      row.data = ul_side_bits;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= COMMIT_IDLE;
      row_index  <= '0;
      busy       <= '0;
      formed     <= '0;
      head       <= 1'b0;
      alloc_rbuf <= 1'b0;
    end else begin
      if (alloc) begin
        alloc_rbuf <= !alloc_rbuf;
      end
      for (int b = 0; b < NUM_BUF; b++) begin
        if (alloc_write[b]) begin
          busy[b] <= 1'b1;
        end
      end
      if (form_push) begin
        formed[form_done_rbuf] <= 1'b1;
      end
      if (free_head) begin
        busy[head]   <= 1'b0;
        formed[head] <= 1'b0;
        head         <= !head;
      end
      unique case (state)
        COMMIT_IDLE: begin
          if (start_commit) begin
            state <= COMMIT_HDR;
          end
        end
        COMMIT_HDR: begin
          if (hdr_ready) begin
            state     <= COMMIT_ROWS;
            row_index <= '0;
          end
        end
        COMMIT_ROWS: begin
          if (row_ready) begin
            row_index <= row_index + 1'b1;
            if (row.last) begin
              state <= COMMIT_WAIT;
            end
          end
        end
        COMMIT_WAIT: begin
          if (done_valid) begin
            state <= COMMIT_IDLE;
          end
        end
        default: state <= COMMIT_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  logic [NUM_BUF-1:0] rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_ready <= '0;
    end else begin
      for (int b = 0; b < NUM_BUF; b++) begin
        if (alloc_write[b]) begin
          rec_ready[b] <= 1'b0;
        end
      end
      if (rec_done) begin
        rec_ready[rec_done_rbuf] <= 1'b1;
      end
    end
  end

  a_rec_before_form :
  assert property (@(posedge clk) disable iff (!rst_n) form_push |-> rec_ready[form_done_rbuf]);
  a_rec_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_done |-> busy[rec_done_rbuf] && !formed[rec_done_rbuf]);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_ready);
  a_alloc_apart :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |=> !alloc);
  a_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> busy[wr_rbuf] && !formed[wr_rbuf]);
  a_side_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    side_valid |-> busy[side_rbuf] && !formed[side_rbuf]);
  a_form_room :
  assert property (@(posedge clk) disable iff (!rst_n) form_push |-> form_push_ready);
  a_retire_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid && state == COMMIT_IDLE |-> formed[head]);
  a_retire_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid && state == COMMIT_IDLE |-> retire_cmd.rob == buf_cmd[head].rob);
  a_form_pending :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(form_count) <= 32'($countones(busy)));
  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == COMMIT_WAIT |-> 32'(end_count) < NUM_BUF);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_done_valid |-> state == COMMIT_WAIT && !head_dir);
  a_dl_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_cm_done_valid |-> state == COMMIT_WAIT && head_dir);
  a_form_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    form_done |-> busy[form_done_rbuf] && !formed[form_done_rbuf]);
  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_hdr_valid && !cm_hdr_ready |=> cm_hdr_valid && $stable(
      cm_hdr
  ));
  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_row_valid && !cm_row_ready |=> cm_row_valid && $stable(
      cm_row
  ));
  a_dl_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_cm_hdr_valid && !dl_cm_hdr_ready |=> dl_cm_hdr_valid && $stable(
      dl_cm_hdr
  ));
  a_dl_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dl_cm_row_valid && !dl_cm_row_ready |=> dl_cm_row_valid && $stable(
      dl_cm_row
  ));
  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && row_index < SZ.ws_row_idx_w'(SZ.num_layer) |-> read_row == row_index + 1'b1);
  a_read_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && row_index < SZ.ws_row_idx_w'(SZ.num_layer) && !skid_valid |-> $past(
      g_slice[0].ram_re
  ) && $past(
      g_slice[0].ram_raddr
  ) == {head, ROW_AW'(row_index)});

  for (genvar s = 0; s < SLICES; s++) begin : g_slice_check
    a_slice_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_slice[s].ram_re == g_slice[0].ram_re
      && g_slice[s].ram_raddr == {head, ROW_AW'(read_row)});
  end

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));
`endif

endmodule
