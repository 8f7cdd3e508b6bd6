// ehn_memif_wch: AW, W and B channels of one memory port.
// Entries of the write-back buffer that belong to this port are queued by index in
// acceptance order. The head issues AW (AWID = entry index) and its two W beats (WSTRB = the
// line's byte enables per beat, AWUSER[0] = poison) once no older write of the same line
// lacks its B response (ent_blocked_i); W may be valid in the same cycle as AW. The head
// leaves the queue when AW and both W beats are accepted; the next head follows in the next
// cycle, so W runs back to back across lines. BREADY is always high; b_done_o marks the entry
// whose B arrived (freed in the buffer), b_err_o pulses on SLVERR or DECERR.
// AW and W fields come from the buffer flops through an entry select of registered indices.
// Ordering: one port's writes leave in acceptance order; a blocked head stalls the port.

module ehn_memif_wch (
  clk,
  rst_n,
  push_valid_i,
  push_idx_i,
  ent_line_i,
  ent_data_i,
  ent_be_i,
  ent_poison_i,
  ent_blocked_i,
  b_done_o,
  b_err_o,
  mem_awid_o,
  mem_awaddr_o,
  mem_awlen_o,
  mem_awsize_o,
  mem_awburst_o,
  mem_awlock_o,
  mem_awcache_o,
  mem_awprot_o,
  mem_awqos_o,
  mem_awuser_o,
  mem_awvalid_o,
  mem_awready_i,
  mem_wdata_o,
  mem_wstrb_o,
  mem_wlast_o,
  mem_wvalid_o,
  mem_wready_i,
  mem_bid_i,
  mem_bresp_i,
  mem_bvalid_i,
  mem_bready_o
);

  parameter PA_W = 40;  // physical address width
  parameter WBB_DEPTH = 8;  // write-back buffer entries, power of 2

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam IDX_W = (WBB_DEPTH > 1) ? $clog2(WBB_DEPTH) : 1;

  // AW field values of a one-line write
  localparam [AXI_LEN_W-1:0] WCH_AXLEN = 8'd1;  // two beats
  localparam [AXI_SIZE_W-1:0] WCH_AXSIZE = 3'd5;  // 32 bytes per beat
  localparam [AXI_CACHE_W-1:0] WCH_AXCACHE = 4'b0011;  // bufferable, modifiable

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Entry allocated for this port
  input wire push_valid_i;
  input wire [IDX_W-1:0] push_idx_i;
  // Write-back buffer contents
  input wire [WBB_DEPTH*LINE_W-1:0] ent_line_i;
  input wire [WBB_DEPTH*EHN_LINE_W-1:0] ent_data_i;
  input wire [WBB_DEPTH*EHN_LINE_BE_W-1:0] ent_be_i;
  input wire [WBB_DEPTH-1:0] ent_poison_i;
  input wire [WBB_DEPTH-1:0] ent_blocked_i;
  // B received (entry bit) and error pulse
  output wire [WBB_DEPTH-1:0] b_done_o;
  output wire b_err_o;
  // AXI4 AW channel
  output wire [MEM_ID_W-1:0] mem_awid_o;
  output wire [PA_W-1:0] mem_awaddr_o;
  output wire [AXI_LEN_W-1:0] mem_awlen_o;
  output wire [AXI_SIZE_W-1:0] mem_awsize_o;
  output wire [AXI_BURST_W-1:0] mem_awburst_o;
  output wire mem_awlock_o;
  output wire [AXI_CACHE_W-1:0] mem_awcache_o;
  output wire [AXI_PROT_W-1:0] mem_awprot_o;
  output wire [AXI_QOS_W-1:0] mem_awqos_o;
  output wire [MEM_AWUSER_W-1:0] mem_awuser_o;
  output wire mem_awvalid_o;
  input wire mem_awready_i;
  // AXI4 W channel
  output wire [EHN_BEAT_W-1:0] mem_wdata_o;
  output wire [EHN_BEAT_BE_W-1:0] mem_wstrb_o;
  output wire mem_wlast_o;
  output wire mem_wvalid_o;
  input wire mem_wready_i;
  // AXI4 B channel
  input wire [MEM_ID_W-1:0] mem_bid_i;
  input wire [AXI_RESP_W-1:0] mem_bresp_i;
  input wire mem_bvalid_i;
  output wire mem_bready_o;

  generate
    if (IDX_W > MEM_ID_W) begin : g_bad_id_w
      $error("ehn_memif_wch: AWID must hold the buffer index");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Index queue: never full when an entry is allocated (it holds at most the entries in use)
  // -------------------------------------------------------------------------
  wire             wch_head_valid;
  wire [IDX_W-1:0] wch_head_idx;
  wire             wch_pop;

  ehn_fifo #(
    .WIDTH(IDX_W),
    .DEPTH(WBB_DEPTH)
  ) u_idx_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (push_valid_i),
    /* verilator lint_off PINCONNECTEMPTY */
    .in_ready_o (),                // never full: it holds at most the WBB_DEPTH entries in use
    /* verilator lint_on PINCONNECTEMPTY */
    .in_data_i  (push_idx_i),
    .out_valid_o(wch_head_valid),
    .out_ready_i(wch_pop),
    .out_data_o (wch_head_idx),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()                 // occupancy not needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // -------------------------------------------------------------------------
  // Head sequencing: AW once, W beat 0 then beat 1
  // -------------------------------------------------------------------------
  reg  wch_aw_done_q;
  reg  wch_aw_done_d;
  reg  wch_w_done_q;
  reg  wch_w_done_d;
  reg  wch_w_beat_q;
  reg  wch_w_beat_d;
  wire wch_head_go;
  wire wch_aw_fire;
  wire wch_w_fire;
  wire wch_aw_fin;
  wire wch_w_fin;

  // Blocking is set only when an entry is allocated, so an issued head never becomes blocked
  // again and AWVALID/WVALID stay high until accepted.
  assign wch_head_go   = wch_head_valid && !ent_blocked_i[wch_head_idx];
  assign mem_awvalid_o = wch_head_go && !wch_aw_done_q;
  assign mem_wvalid_o  = wch_head_go && !wch_w_done_q;
  assign wch_aw_fire   = mem_awvalid_o && mem_awready_i;
  assign wch_w_fire    = mem_wvalid_o && mem_wready_i;
  assign wch_aw_fin    = wch_aw_done_q || wch_aw_fire;
  assign wch_w_fin     = wch_w_done_q || (wch_w_fire && wch_w_beat_q);
  assign wch_pop       = wch_head_valid && wch_aw_fin && wch_w_fin;

  always @* begin
    wch_aw_done_d = wch_aw_done_q;
    if (wch_pop) begin
      wch_aw_done_d = 1'b0;
    end else if (wch_aw_fire) begin
      wch_aw_done_d = 1'b1;
    end
  end

  always @* begin
    wch_w_done_d = wch_w_done_q;
    if (wch_pop) begin
      wch_w_done_d = 1'b0;
    end else if (wch_w_fire && wch_w_beat_q) begin
      wch_w_done_d = 1'b1;
    end
  end

  always @* begin
    wch_w_beat_d = wch_w_beat_q;
    if (wch_w_fire) begin
      wch_w_beat_d = !wch_w_beat_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wch_aw_done_q <= 1'b0;
      wch_w_done_q  <= 1'b0;
      wch_w_beat_q  <= 1'b0;
    end else begin
      wch_aw_done_q <= wch_aw_done_d;
      wch_w_done_q  <= wch_w_done_d;
      wch_w_beat_q  <= wch_w_beat_d;
    end
  end

  // -------------------------------------------------------------------------
  // AW and W fields of the head entry
  // -------------------------------------------------------------------------
  wire [       LINE_W-1:0] wch_line;
  wire [   EHN_LINE_W-1:0] wch_data;
  wire [EHN_LINE_BE_W-1:0] wch_be;

  assign wch_line = ent_line_i[wch_head_idx*LINE_W+:LINE_W];
  assign wch_data = ent_data_i[wch_head_idx*EHN_LINE_W+:EHN_LINE_W];
  assign wch_be = ent_be_i[wch_head_idx*EHN_LINE_BE_W+:EHN_LINE_BE_W];

  assign mem_awid_o = {{(MEM_ID_W - IDX_W) {1'b0}}, wch_head_idx};
  assign mem_awaddr_o = {wch_line, {EHN_LINE_OFF_W{1'b0}}};
  assign mem_awlen_o = WCH_AXLEN;
  assign mem_awsize_o = WCH_AXSIZE;
  assign mem_awburst_o = AXI_BURST_INCR;
  assign mem_awlock_o = 1'b0;
  assign mem_awcache_o = WCH_AXCACHE;
  assign mem_awprot_o = {AXI_PROT_W{1'b0}};
  assign mem_awqos_o = {AXI_QOS_W{1'b0}};
  assign mem_awuser_o = {{(MEM_AWUSER_W - 1) {1'b0}}, ent_poison_i[wch_head_idx]};

  assign mem_wdata_o = wch_w_beat_q ? wch_data[EHN_LINE_W-1:EHN_BEAT_W] : wch_data[EHN_BEAT_W-1:0];
  assign mem_wstrb_o = wch_w_beat_q ? wch_be[EHN_LINE_BE_W-1:EHN_BEAT_BE_W] :
      wch_be[EHN_BEAT_BE_W-1:0];
  assign mem_wlast_o = wch_w_beat_q;

  // -------------------------------------------------------------------------
  // B: always accepted; BID's low bits are the entry index (upper bits are zero)
  // -------------------------------------------------------------------------
  wire [IDX_W-1:0] wch_bid_idx;

  assign wch_bid_idx  = mem_bid_i[IDX_W-1:0];
  assign mem_bready_o = 1'b1;
  assign b_err_o      = mem_bvalid_i && mem_bresp_i[1];

  genvar ent;
  generate
    for (ent = 0; ent < WBB_DEPTH; ent = ent + 1) begin : g_bdone
      assign b_done_o[ent] = mem_bvalid_i && (wch_bid_idx == ent);
    end
  endgenerate

  // Unused: BID bits above the entry index and BRESP[0] (EXOKAY is not expected; OKAY and
  // EXOKAY are both success).
  wire wch_unused;
  assign wch_unused = ^{mem_bid_i[MEM_ID_W-1:IDX_W], mem_bresp_i[0]};

endmodule
