module olm_wstore_hazard_check
  import olm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic        [GROUP_W-1:0] watch_group,
    input logic        [ SLOT_W-1:0] watch_slot,
    input logic        [  SYM_W-1:0] watch_symbol,
    input logic                      cm_hdr_valid,
    input logic                      cm_hdr_ready,
    input commit_hdr_t               cm_hdr,
    input logic                      pub_valid,
    input pub_t                      pub,
    input logic                      rd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the position fields of the tag matter
    input ul_tag_t                   rd_tag
    // verilator lint_on UNUSEDSIGNAL
);

  logic                     seen_first_q;
  logic                     seen_past_q;
  ver_t                     published_q;
  // verilator lint_off UNUSEDSIGNAL
  // the header's direction and new version are not needed
  commit_hdr_t              hdr_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [SLOT_W-1:0] slot_diff;
  logic                     beat_first;
  logic                     beat_past;
  logic                     watched;
  logic                     same_ver;
  logic                     allowed;

  // events since reset for the watched group and DMRS symbol
  assign slot_diff = rd_tag.slot - watch_slot;
  assign beat_first = rd_valid && rd_tag.grp_first && rd_tag.slot == watch_slot &&
      rd_tag.symbol == watch_symbol && rd_tag.group >= watch_group;
  assign beat_past = rd_valid && ((slot_diff != '0 && !slot_diff[SLOT_W-1]) ||
      (slot_diff == '0 && rd_tag.symbol > watch_symbol));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_first_q <= 1'b0;
      seen_past_q  <= 1'b0;
      published_q  <= '0;
      hdr_q        <= '0;
    end else begin
      seen_first_q <= seen_first_q || beat_first;
      seen_past_q  <= seen_past_q || beat_past;
      if (pub_valid && pub.group == watch_group) begin
        published_q <= pub.ver;
      end
      if (cm_hdr_valid && cm_hdr_ready) begin
        hdr_q <= cm_hdr;
      end
    end
  end

  assign watched = pub_valid && pub.group == watch_group && hdr_q.group == watch_group &&
      hdr_q.slot == watch_slot && hdr_q.symbol == watch_symbol;
  assign same_ver = published_q.valid && hdr_q.prev_ver.valid &&
      published_q.slot == hdr_q.prev_ver.slot && published_q.idx == hdr_q.prev_ver.idx;
  assign allowed = seen_first_q || seen_past_q || !same_ver;

`ifdef FORMAL
  f_no_early_publication :
  assert property (@(posedge clk) !rst_n || !watched || allowed);
`else
  a_no_early_publication :
  assert property (@(posedge clk) disable iff (!rst_n) watched |-> allowed);
`endif

endmodule
