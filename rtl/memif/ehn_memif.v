// ehn_memif: memory interface, N_MEM AXI4 masters interleaved by line address.
// Reads (rd_*): the port is line[MEM_SEL_W-1:0]. A read accepted in cycle t is on ARVALID in
// cycle t+1 (ehn_memif_rdq), unless the write-back buffer holds its line: a full-line entry
// answers it directly (forward queue), a partial entry overlays its bytes on the AXI data.
// Writes (wr_*): the line is copied from the ingress write-data slot in the handshake cycle
// (ehn_memif_wbb); wd_rel_* and wr_done_* pulse in the next cycle, from which the line is
// visible to later reads. Forwarded lines (swb_*, from direct transfer, all bytes enabled)
// enter the buffer the same way, one write of either input per cycle, with no pulses back.
// Each port's write channel (ehn_memif_wch) issues AW/W from the buffer; an entry is freed
// on its B response once no read still uses it.
// Read data: each port's R beats and forwarded lines form its md_* stream, one whole line at a
// time (ehn_memif_rret); md_* are registers, RREADY is registered.
// flt_mem_resp_o pulses (registered) for an RRESP or BRESP of SLVERR or DECERR.
// Requirement on the memory: R beats of different IDs are not interleaved.
// Handshakes: valid/ready; wr_ready_o / swb_ready_o are low while the buffer is full or the
// other input wins the cycle, rd_ready_o while the port's read or forward queue is full.

module ehn_memif (
  clk,
  rst_n,
  rd_valid_i,
  rd_ready_o,
  rd_trk_i,
  rd_line_i,
  wr_valid_i,
  wr_ready_o,
  wr_trk_i,
  wr_line_i,
  wr_port_i,
  wr_slot_i,
  wd_rd_port_o,
  wd_rd_slot_o,
  wd_rd_data_i,
  wd_rd_be_i,
  wd_rd_poison_i,
  wd_rel_valid_o,
  wd_rel_port_o,
  wd_rel_slot_o,
  wr_done_valid_o,
  wr_done_trk_o,
  md_valid_o,
  md_ready_i,
  md_trk_o,
  md_beat_o,
  md_data_o,
  md_poison_o,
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
  mem_bready_o,
  mem_arid_o,
  mem_araddr_o,
  mem_arlen_o,
  mem_arsize_o,
  mem_arburst_o,
  mem_arlock_o,
  mem_arcache_o,
  mem_arprot_o,
  mem_arqos_o,
  mem_arvalid_o,
  mem_arready_i,
  mem_rid_i,
  mem_rdata_i,
  mem_rresp_i,
  mem_rlast_i,
  mem_rvalid_i,
  mem_rready_o,
  swb_valid_i,
  swb_ready_o,
  swb_trk_i,
  swb_line_i,
  swb_data_i,
  swb_poison_i,
  flt_mem_resp_o
);

  parameter N_CCP = 8;  // coherent ports (write-data slot owners)
  parameter N_MEM = 2;  // memory ports, 1, 2 or 4
  parameter TRK_DEPTH = 128;  // tracker entries
  parameter PA_W = 40;  // physical address width

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam MEM_SEL_W = $clog2(N_MEM);
  localparam PSEL_W = (N_MEM > 1) ? MEM_SEL_W : 1;
  // Sizes of the buffers (doc/units/memory_interface.rst, storage)
  localparam WBB_DEPTH = 8;  // write-back buffer entries, shared by all ports
  localparam WBB_IDX_W = $clog2(WBB_DEPTH);
  localparam RDQ_DEPTH = 4;  // per-port read FIFO behind the AR register
  localparam FWDQ_DEPTH = 4;  // per-port forward queue

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Read requests from the tracker
  input wire rd_valid_i;
  output wire rd_ready_o;
  input wire [TRK_W-1:0] rd_trk_i;
  input wire [LINE_W-1:0] rd_line_i;
  // Write requests from the tracker
  input wire wr_valid_i;
  output wire wr_ready_o;
  input wire [TRK_W-1:0] wr_trk_i;
  input wire [LINE_W-1:0] wr_line_i;
  input wire [CCP_PORT_W-1:0] wr_port_i;
  input wire [CCP_WD_SLOT_W-1:0] wr_slot_i;
  // Write-data slot read port (ingress) and slot release
  output wire [CCP_PORT_W-1:0] wd_rd_port_o;
  output wire [CCP_WD_SLOT_W-1:0] wd_rd_slot_o;
  input wire [EHN_LINE_W-1:0] wd_rd_data_i;
  input wire [EHN_LINE_BE_W-1:0] wd_rd_be_i;
  input wire wd_rd_poison_i;
  output wire wd_rel_valid_o;
  output wire [CCP_PORT_W-1:0] wd_rel_port_o;
  output wire [CCP_WD_SLOT_W-1:0] wd_rel_slot_o;
  // Write visible to later reads (to the tracker)
  output wire wr_done_valid_o;
  output wire [TRK_W-1:0] wr_done_trk_o;
  // Read-data streams, one per memory port (to direct transfer)
  output wire [N_MEM-1:0] md_valid_o;
  input wire [N_MEM-1:0] md_ready_i;
  output wire [N_MEM*TRK_W-1:0] md_trk_o;
  output wire [N_MEM-1:0] md_beat_o;
  output wire [N_MEM*EHN_BEAT_W-1:0] md_data_o;
  output wire [N_MEM-1:0] md_poison_o;
  // AXI4 memory masters: AW
  output wire [N_MEM*MEM_ID_W-1:0] mem_awid_o;
  output wire [N_MEM*PA_W-1:0] mem_awaddr_o;
  output wire [N_MEM*AXI_LEN_W-1:0] mem_awlen_o;
  output wire [N_MEM*AXI_SIZE_W-1:0] mem_awsize_o;
  output wire [N_MEM*AXI_BURST_W-1:0] mem_awburst_o;
  output wire [N_MEM-1:0] mem_awlock_o;
  output wire [N_MEM*AXI_CACHE_W-1:0] mem_awcache_o;
  output wire [N_MEM*AXI_PROT_W-1:0] mem_awprot_o;
  output wire [N_MEM*AXI_QOS_W-1:0] mem_awqos_o;
  output wire [N_MEM*MEM_AWUSER_W-1:0] mem_awuser_o;
  output wire [N_MEM-1:0] mem_awvalid_o;
  input wire [N_MEM-1:0] mem_awready_i;
  // AXI4 memory masters: W
  output wire [N_MEM*EHN_BEAT_W-1:0] mem_wdata_o;
  output wire [N_MEM*EHN_BEAT_BE_W-1:0] mem_wstrb_o;
  output wire [N_MEM-1:0] mem_wlast_o;
  output wire [N_MEM-1:0] mem_wvalid_o;
  input wire [N_MEM-1:0] mem_wready_i;
  // AXI4 memory masters: B
  input wire [N_MEM*MEM_ID_W-1:0] mem_bid_i;
  input wire [N_MEM*AXI_RESP_W-1:0] mem_bresp_i;
  input wire [N_MEM-1:0] mem_bvalid_i;
  output wire [N_MEM-1:0] mem_bready_o;
  // AXI4 memory masters: AR
  output wire [N_MEM*MEM_ID_W-1:0] mem_arid_o;
  output wire [N_MEM*PA_W-1:0] mem_araddr_o;
  output wire [N_MEM*AXI_LEN_W-1:0] mem_arlen_o;
  output wire [N_MEM*AXI_SIZE_W-1:0] mem_arsize_o;
  output wire [N_MEM*AXI_BURST_W-1:0] mem_arburst_o;
  output wire [N_MEM-1:0] mem_arlock_o;
  output wire [N_MEM*AXI_CACHE_W-1:0] mem_arcache_o;
  output wire [N_MEM*AXI_PROT_W-1:0] mem_arprot_o;
  output wire [N_MEM*AXI_QOS_W-1:0] mem_arqos_o;
  output wire [N_MEM-1:0] mem_arvalid_o;
  input wire [N_MEM-1:0] mem_arready_i;
  // AXI4 memory masters: R
  input wire [N_MEM*MEM_ID_W-1:0] mem_rid_i;
  input wire [N_MEM*EHN_BEAT_W-1:0] mem_rdata_i;
  input wire [N_MEM*AXI_RESP_W-1:0] mem_rresp_i;
  input wire [N_MEM-1:0] mem_rlast_i;
  input wire [N_MEM-1:0] mem_rvalid_i;
  output wire [N_MEM-1:0] mem_rready_o;
  // Write-back of forwarded dirty lines from direct transfer. swb_trk_i names the tracker
  // entry for checkers only: nothing is reported back (direct transfer's fwd_done covers it).
  input wire swb_valid_i;
  output wire swb_ready_o;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TRK_W-1:0] swb_trk_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LINE_W-1:0] swb_line_i;
  input wire [EHN_LINE_W-1:0] swb_data_i;
  input wire swb_poison_i;
  // Fault event
  output wire flt_mem_resp_o;  // RRESP/BRESP SLVERR or DECERR

  // -------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------
  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_memif: N_CCP must be 1 to 16");
    end
    if (N_MEM != 1 && N_MEM != 2 && N_MEM != 4) begin : g_bad_n_mem
      $error("ehn_memif: N_MEM must be 1, 2 or 4");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_memif: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_memif: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Write-back buffer
  // -------------------------------------------------------------------------
  wire                               mi_alloc_valid;
  wire [              WBB_IDX_W-1:0] mi_alloc_idx;
  // Only the interleave bits of the accepted write's line select its write channel.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 LINE_W-1:0] mi_alloc_line;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                               mi_rd_hit;
  wire [              WBB_IDX_W-1:0] mi_rd_hit_idx;
  wire                               mi_rd_hit_full;
  wire                               mi_rd_fire;
  reg  [              WBB_DEPTH-1:0] mi_pin_dec_fwd;
  reg  [              WBB_DEPTH-1:0] mi_pin_dec_ovl;
  reg  [              WBB_DEPTH-1:0] mi_b_done;
  wire [       WBB_DEPTH*LINE_W-1:0] mi_ent_line;
  wire [   WBB_DEPTH*EHN_LINE_W-1:0] mi_ent_data;
  wire [WBB_DEPTH*EHN_LINE_BE_W-1:0] mi_ent_be;
  wire [              WBB_DEPTH-1:0] mi_ent_poison;
  wire [              WBB_DEPTH-1:0] mi_ent_blocked;

  ehn_memif_wbb #(
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W),
    .WBB_DEPTH(WBB_DEPTH)
  ) u_wbb (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_valid_i     (wr_valid_i),
    .wr_ready_o     (wr_ready_o),
    .wr_trk_i       (wr_trk_i),
    .wr_line_i      (wr_line_i),
    .wr_port_i      (wr_port_i),
    .wr_slot_i      (wr_slot_i),
    .swb_valid_i    (swb_valid_i),
    .swb_ready_o    (swb_ready_o),
    .swb_line_i     (swb_line_i),
    .swb_data_i     (swb_data_i),
    .swb_poison_i   (swb_poison_i),
    .wd_rd_port_o   (wd_rd_port_o),
    .wd_rd_slot_o   (wd_rd_slot_o),
    .wd_rd_data_i   (wd_rd_data_i),
    .wd_rd_be_i     (wd_rd_be_i),
    .wd_rd_poison_i (wd_rd_poison_i),
    .wd_rel_valid_o (wd_rel_valid_o),
    .wd_rel_port_o  (wd_rel_port_o),
    .wd_rel_slot_o  (wd_rel_slot_o),
    .wr_done_valid_o(wr_done_valid_o),
    .wr_done_trk_o  (wr_done_trk_o),
    .alloc_valid_o  (mi_alloc_valid),
    .alloc_idx_o    (mi_alloc_idx),
    .alloc_line_o   (mi_alloc_line),
    .rd_line_i      (rd_line_i),
    .rd_hit_o       (mi_rd_hit),
    .rd_hit_idx_o   (mi_rd_hit_idx),
    .rd_hit_full_o  (mi_rd_hit_full),
    .pin_inc_i      (mi_rd_fire),
    .pin_dec_fwd_i  (mi_pin_dec_fwd),
    .pin_dec_ovl_i  (mi_pin_dec_ovl),
    .b_done_i       (mi_b_done),
    .ent_line_o     (mi_ent_line),
    .ent_data_o     (mi_ent_data),
    .ent_be_o       (mi_ent_be),
    .ent_poison_o   (mi_ent_poison),
    .ent_blocked_o  (mi_ent_blocked)
  );

  // -------------------------------------------------------------------------
  // Read acceptance: interleave and routing (AR, forward, or AR with overlay)
  // -------------------------------------------------------------------------
  wire [PSEL_W-1:0] mi_rd_port;
  wire [PSEL_W-1:0] mi_wr_port;
  wire [ N_MEM-1:0] mi_rdq_ready;
  wire [ N_MEM-1:0] mi_fwdq_ready;
  wire              mi_rd_to_fwd;
  wire              mi_rd_to_ar;
  wire              mi_rd_ovl_set;

  generate
    if (N_MEM > 1) begin : g_psel
      assign mi_rd_port = rd_line_i[MEM_SEL_W-1:0];
      assign mi_wr_port = mi_alloc_line[MEM_SEL_W-1:0];
    end else begin : g_psel_one
      assign mi_rd_port = 1'b0;
      assign mi_wr_port = 1'b0;
    end
  endgenerate

  // Ready from the addressed port's registered queue flags (never from the buffer lookup).
  assign rd_ready_o    = mi_rdq_ready[mi_rd_port] && mi_fwdq_ready[mi_rd_port];
  assign mi_rd_fire    = rd_valid_i && rd_ready_o;
  assign mi_rd_to_fwd  = mi_rd_fire && mi_rd_hit && mi_rd_hit_full;
  assign mi_rd_to_ar   = mi_rd_fire && !(mi_rd_hit && mi_rd_hit_full);
  assign mi_rd_ovl_set = mi_rd_fire && mi_rd_hit && !mi_rd_hit_full;

  // -------------------------------------------------------------------------
  // Overlay table: per tracker entry, the partial buffer entry its AXI read overlays.
  // Set at read acceptance, cleared after the read's last R beat. A tracker entry has at
  // most one memory read in flight, so a set and a clear never meet on one entry.
  // -------------------------------------------------------------------------
  reg     [      TRK_DEPTH-1:0] mi_ovl_valid_q;
  reg     [      TRK_DEPTH-1:0] mi_ovl_valid_d;
  wire    [    N_MEM*TRK_W-1:0] mi_ovl_trk;
  wire    [          N_MEM-1:0] mi_ovl_clr;
  wire    [          N_MEM-1:0] mi_ovl_hit;
  wire    [N_MEM*WBB_IDX_W-1:0] mi_ovl_idx;
  integer                       port_m;

  always @* begin
    mi_ovl_valid_d = mi_ovl_valid_q;
    for (port_m = 0; port_m < N_MEM; port_m = port_m + 1) begin
      if (mi_ovl_clr[port_m]) begin
        mi_ovl_valid_d[mi_ovl_trk[port_m*TRK_W+:TRK_W]] = 1'b0;
      end
    end
    if (mi_rd_ovl_set) begin
      mi_ovl_valid_d[rd_trk_i] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_ovl_valid_q <= {TRK_DEPTH{1'b0}};
    end else begin
      mi_ovl_valid_q <= mi_ovl_valid_d;
    end
  end

  wire [TRK_DEPTH*WBB_IDX_W-1:0] mi_ovl_tbl;

  genvar trk;
  generate
    for (trk = 0; trk < TRK_DEPTH; trk = trk + 1) begin : g_ovl
      reg [WBB_IDX_W-1:0] idx_q;

      always @(posedge clk) begin
        if (mi_rd_ovl_set && (rd_trk_i == trk)) begin
          idx_q <= mi_rd_hit_idx;
        end
      end

      assign mi_ovl_tbl[trk*WBB_IDX_W+:WBB_IDX_W] = idx_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Per memory port: read queue and AR, write channel, read-data return
  // -------------------------------------------------------------------------
  wire [N_MEM*WBB_DEPTH-1:0] mi_port_dec_fwd;
  wire [N_MEM*WBB_DEPTH-1:0] mi_port_dec_ovl;
  wire [N_MEM*WBB_DEPTH-1:0] mi_port_b_done;
  wire [          N_MEM-1:0] mi_port_b_err;
  wire [          N_MEM-1:0] mi_port_r_err;

  genvar port;
  generate
    for (port = 0; port < N_MEM; port = port + 1) begin : g_port
      wire             sel_rd;
      wire             sel_wr;
      wire [TRK_W-1:0] ovl_trk;

      assign sel_rd                                = (mi_rd_port == port);
      assign sel_wr                                = (mi_wr_port == port);
      assign ovl_trk                               = mi_ovl_trk[port*TRK_W+:TRK_W];

      // Overlay table read for the R beat's tracker entry (RID).
      assign mi_ovl_hit[port]                      = mi_ovl_valid_q[ovl_trk];
      assign mi_ovl_idx[port*WBB_IDX_W+:WBB_IDX_W] = mi_ovl_tbl[ovl_trk*WBB_IDX_W+:WBB_IDX_W];

      ehn_memif_rdq #(
        .TRK_DEPTH(TRK_DEPTH),
        .PA_W     (PA_W),
        .RDQ_DEPTH(RDQ_DEPTH)
      ) u_rdq (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid_i   (mi_rd_to_ar && sel_rd),
        .in_ready_o   (mi_rdq_ready[port]),
        .in_trk_i     (rd_trk_i),
        .in_line_i    (rd_line_i),
        .mem_arid_o   (mem_arid_o[port*MEM_ID_W+:MEM_ID_W]),
        .mem_araddr_o (mem_araddr_o[port*PA_W+:PA_W]),
        .mem_arlen_o  (mem_arlen_o[port*AXI_LEN_W+:AXI_LEN_W]),
        .mem_arsize_o (mem_arsize_o[port*AXI_SIZE_W+:AXI_SIZE_W]),
        .mem_arburst_o(mem_arburst_o[port*AXI_BURST_W+:AXI_BURST_W]),
        .mem_arlock_o (mem_arlock_o[port]),
        .mem_arcache_o(mem_arcache_o[port*AXI_CACHE_W+:AXI_CACHE_W]),
        .mem_arprot_o (mem_arprot_o[port*AXI_PROT_W+:AXI_PROT_W]),
        .mem_arqos_o  (mem_arqos_o[port*AXI_QOS_W+:AXI_QOS_W]),
        .mem_arvalid_o(mem_arvalid_o[port]),
        .mem_arready_i(mem_arready_i[port])
      );

      ehn_memif_wch #(
        .PA_W     (PA_W),
        .WBB_DEPTH(WBB_DEPTH)
      ) u_wch (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_valid_i (mi_alloc_valid && sel_wr),
        .push_idx_i   (mi_alloc_idx),
        .ent_line_i   (mi_ent_line),
        .ent_data_i   (mi_ent_data),
        .ent_be_i     (mi_ent_be),
        .ent_poison_i (mi_ent_poison),
        .ent_blocked_i(mi_ent_blocked),
        .b_done_o     (mi_port_b_done[port*WBB_DEPTH+:WBB_DEPTH]),
        .b_err_o      (mi_port_b_err[port]),
        .mem_awid_o   (mem_awid_o[port*MEM_ID_W+:MEM_ID_W]),
        .mem_awaddr_o (mem_awaddr_o[port*PA_W+:PA_W]),
        .mem_awlen_o  (mem_awlen_o[port*AXI_LEN_W+:AXI_LEN_W]),
        .mem_awsize_o (mem_awsize_o[port*AXI_SIZE_W+:AXI_SIZE_W]),
        .mem_awburst_o(mem_awburst_o[port*AXI_BURST_W+:AXI_BURST_W]),
        .mem_awlock_o (mem_awlock_o[port]),
        .mem_awcache_o(mem_awcache_o[port*AXI_CACHE_W+:AXI_CACHE_W]),
        .mem_awprot_o (mem_awprot_o[port*AXI_PROT_W+:AXI_PROT_W]),
        .mem_awqos_o  (mem_awqos_o[port*AXI_QOS_W+:AXI_QOS_W]),
        .mem_awuser_o (mem_awuser_o[port*MEM_AWUSER_W+:MEM_AWUSER_W]),
        .mem_awvalid_o(mem_awvalid_o[port]),
        .mem_awready_i(mem_awready_i[port]),
        .mem_wdata_o  (mem_wdata_o[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .mem_wstrb_o  (mem_wstrb_o[port*EHN_BEAT_BE_W+:EHN_BEAT_BE_W]),
        .mem_wlast_o  (mem_wlast_o[port]),
        .mem_wvalid_o (mem_wvalid_o[port]),
        .mem_wready_i (mem_wready_i[port]),
        .mem_bid_i    (mem_bid_i[port*MEM_ID_W+:MEM_ID_W]),
        .mem_bresp_i  (mem_bresp_i[port*AXI_RESP_W+:AXI_RESP_W]),
        .mem_bvalid_i (mem_bvalid_i[port]),
        .mem_bready_o (mem_bready_o[port])
      );

      ehn_memif_rret #(
        .TRK_DEPTH (TRK_DEPTH),
        .WBB_DEPTH (WBB_DEPTH),
        .FWDQ_DEPTH(FWDQ_DEPTH)
      ) u_rret (
        .clk          (clk),
        .rst_n        (rst_n),
        .fwd_valid_i  (mi_rd_to_fwd && sel_rd),
        .fwd_ready_o  (mi_fwdq_ready[port]),
        .fwd_trk_i    (rd_trk_i),
        .fwd_idx_i    (mi_rd_hit_idx),
        .ent_data_i   (mi_ent_data),
        .ent_be_i     (mi_ent_be),
        .ent_poison_i (mi_ent_poison),
        .ovl_trk_o    (mi_ovl_trk[port*TRK_W+:TRK_W]),
        .ovl_hit_i    (mi_ovl_hit[port]),
        .ovl_idx_i    (mi_ovl_idx[port*WBB_IDX_W+:WBB_IDX_W]),
        .ovl_clr_o    (mi_ovl_clr[port]),
        .pin_dec_fwd_o(mi_port_dec_fwd[port*WBB_DEPTH+:WBB_DEPTH]),
        .pin_dec_ovl_o(mi_port_dec_ovl[port*WBB_DEPTH+:WBB_DEPTH]),
        .r_err_o      (mi_port_r_err[port]),
        .mem_rid_i    (mem_rid_i[port*MEM_ID_W+:MEM_ID_W]),
        .mem_rdata_i  (mem_rdata_i[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .mem_rresp_i  (mem_rresp_i[port*AXI_RESP_W+:AXI_RESP_W]),
        .mem_rlast_i  (mem_rlast_i[port]),
        .mem_rvalid_i (mem_rvalid_i[port]),
        .mem_rready_o (mem_rready_o[port]),
        .md_valid_o   (md_valid_o[port]),
        .md_ready_i   (md_ready_i[port]),
        .md_trk_o     (md_trk_o[port*TRK_W+:TRK_W]),
        .md_beat_o    (md_beat_o[port]),
        .md_data_o    (md_data_o[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .md_poison_o  (md_poison_o[port])
      );
    end
  endgenerate

  integer port_n;

  // An entry belongs to the one port its line maps to, so per-entry events from different
  // ports never coincide: the OR over ports loses nothing.
  always @* begin
    mi_pin_dec_fwd = {WBB_DEPTH{1'b0}};
    mi_pin_dec_ovl = {WBB_DEPTH{1'b0}};
    mi_b_done      = {WBB_DEPTH{1'b0}};
    for (port_n = 0; port_n < N_MEM; port_n = port_n + 1) begin
      mi_pin_dec_fwd = mi_pin_dec_fwd | mi_port_dec_fwd[port_n*WBB_DEPTH+:WBB_DEPTH];
      mi_pin_dec_ovl = mi_pin_dec_ovl | mi_port_dec_ovl[port_n*WBB_DEPTH+:WBB_DEPTH];
      mi_b_done      = mi_b_done | mi_port_b_done[port_n*WBB_DEPTH+:WBB_DEPTH];
    end
  end

  // -------------------------------------------------------------------------
  // Memory response error event, registered
  // -------------------------------------------------------------------------
  reg mi_flt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_flt_q <= 1'b0;
    end else begin
      mi_flt_q <= |{mi_port_r_err, mi_port_b_err};
    end
  end

  assign flt_mem_resp_o = mi_flt_q;

endmodule
