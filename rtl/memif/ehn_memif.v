// ehn_memif: memory interface, N_MEM AXI4 masters interleaved by an XOR fold of the line.
// Reads (rd_*): one always-ready input per memory port; input p carries lines whose fold
// (ehn_memif_fold) is p. A read accepted in cycle t is on ARVALID in cycle t+1 behind an idle
// port (ehn_memif_rdq). If the port's write-back buffer holds the line, the read records the
// newest entry, whose bytes replace the memory bytes when the data returns (overlay).
// Writes (wr_*): the line is copied from the ingress write-data slot in the handshake cycle
// into the buffer of its port (ehn_memif_wbb); wd_rel_* and wr_done_* pulse in the next
// cycle, from which the line is visible to later reads. An I/O PutV's line (wr_io_i) is read
// from the I/O bridge instead: io_rd_* in the handshake cycle, its data one cycle later
// (no wd_rel_* pulse: the bridge frees its slot itself). Full lines (all bytes enabled):
// forwarded lines (swb_*) and atomic results (wb_*), merged by a round-robin pre-arbiter,
// enter the same way, one write of any input per cycle, with no pulses back.
// Each port's write channel (ehn_memif_wch) issues AW/W from its buffer with AWID = low line
// bits (a line's writes in order without waiting for B), retries a write once on an error
// response, ends one at the write timeout (HN_TMO_MEM), records the line of a lost write so
// that its reads are poisoned, and frees an entry on its final B once no read uses it. Read
// data (ehn_memif_rret): R registered first; beats interleave as on R; poison per beat.
// Fault events per port (flt_r_*, flt_b_*; registered); flt_mem_resp_o pulses for any.
// Handshakes: valid/ready; wr_ready_o / swb_ready_o / wb_ready_o are low while the addressed
// port's buffer is full or another input wins the cycle; wr_room_o per port for the tracker.

module ehn_memif (
  clk,
  rst_n,
  rd_valid_i,
  rd_ready_o,
  rd_trk_i,
  rd_line_i,
  wr_valid_i,
  wr_ready_o,
  wr_room_o,
  wr_trk_i,
  wr_line_i,
  wr_port_i,
  wr_slot_i,
  wr_io_i,
  wr_txnid_i,
  wr_poison_i,
  wd_rd_port_o,
  wd_rd_slot_o,
  wd_rd_data_i,
  wd_rd_be_i,
  wd_rd_poison_i,
  wd_rel_valid_o,
  wd_rel_port_o,
  wd_rel_slot_o,
  io_rd_valid_o,
  io_rd_port_o,
  io_rd_txnid_o,
  io_rd_data_i,
  io_rd_be_i,
  wr_done_valid_o,
  wr_done_trk_o,
  md_valid_o,
  md_ready_i,
  md_trk_o,
  md_beat_o,
  md_last_o,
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
  wb_valid_i,
  wb_ready_o,
  wb_trk_i,
  wb_line_i,
  wb_data_i,
  wb_poison_i,
  cfg_tmo_mem_i,
  flt_mem_resp_o,
  flt_r_valid_o,
  flt_r_kind_o,
  flt_r_id_o,
  flt_b_valid_o,
  flt_b_kind_o,
  flt_b_id_o,
  flt_b_line_o,
  flt_b_ent_o,
  flt_b_tmo_o
);

  parameter N_CCP = 8;  // coherent ports (write-data slot owners)
  parameter N_MEM = 2;  // memory ports, 1, 2 or 4
  parameter TRK_DEPTH = 128;  // tracker entries
  parameter PA_W = 40;  // physical address width
  parameter WBB_DEPTH = 64;  // write-back buffer entries per memory port, power of 2

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam MEM_SEL_W = $clog2(N_MEM);
  localparam PSEL_W = (N_MEM > 1) ? MEM_SEL_W : 1;
  localparam WBB_IDX_W = $clog2(WBB_DEPTH);
  localparam ROW_W = LINE_W + 1 + EHN_LINE_BE_W + EHN_LINE_W;  // buffer RAM row
  // Every tracker entry has at most one read, so a queue of TRK_DEPTH reads is never full.
  localparam RDQ_DEPTH = TRK_DEPTH;

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Read requests, one input per memory port (each always ready); input p: lines of port p
  input wire [N_MEM-1:0] rd_valid_i;
  output wire [N_MEM-1:0] rd_ready_o;
  input wire [N_MEM*TRK_W-1:0] rd_trk_i;
  input wire [N_MEM*LINE_W-1:0] rd_line_i;
  // Write requests from the tracker
  input wire wr_valid_i;
  output wire wr_ready_o;
  // Per memory port, registered: at least 3 free buffer entries. The tracker selects a write
  // only while its port has room, so a write to a full port waits in its tracker entry; one
  // already selected can still meet a full port (full-line writes, the flag's one-cycle lag).
  output wire [N_MEM-1:0] wr_room_o;
  input wire [TRK_W-1:0] wr_trk_i;
  input wire [LINE_W-1:0] wr_line_i;
  input wire [CCP_PORT_W-1:0] wr_port_i;
  input wire [CCP_WD_SLOT_W-1:0] wr_slot_i;
  input wire wr_io_i;  // an I/O PutV: its line is in the I/O bridge, port wr_port_i
  input wire [CCP_TXN_W-1:0] wr_txnid_i;  // the I/O PutV's txnid (names the bridge's slot)
  input wire wr_poison_i;  // the tracker write is poisoned (ORed with the slot's poison)
  // Write-data slot read port (ingress) and slot release
  output wire [CCP_PORT_W-1:0] wd_rd_port_o;
  output wire [CCP_WD_SLOT_W-1:0] wd_rd_slot_o;
  input wire [EHN_LINE_W-1:0] wd_rd_data_i;
  input wire [EHN_LINE_BE_W-1:0] wd_rd_be_i;
  input wire wd_rd_poison_i;
  output wire wd_rel_valid_o;
  output wire [CCP_PORT_W-1:0] wd_rel_port_o;
  output wire [CCP_WD_SLOT_W-1:0] wd_rel_slot_o;
  // I/O bridge write-data read port: select in the write handshake cycle, line one cycle later
  output wire io_rd_valid_o;
  output wire [CCP_PORT_W-1:0] io_rd_port_o;
  output wire [CCP_TXN_W-1:0] io_rd_txnid_o;
  input wire [EHN_LINE_W-1:0] io_rd_data_i;
  input wire [EHN_LINE_BE_W-1:0] io_rd_be_i;
  // Write visible to later reads (to the tracker)
  output wire wr_done_valid_o;
  output wire [TRK_W-1:0] wr_done_trk_o;
  // Read-data streams, one per memory port (to direct transfer)
  output wire [N_MEM-1:0] md_valid_o;
  input wire [N_MEM-1:0] md_ready_i;
  output wire [N_MEM*TRK_W-1:0] md_trk_o;
  output wire [N_MEM-1:0] md_beat_o;
  output wire [N_MEM-1:0] md_last_o;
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
  // Write-back of atomic result lines from the atomic unit (all bytes enabled). wb_trk_i
  // names the tracker entry for checkers only: the atomic unit reports its write itself.
  input wire wb_valid_i;
  output wire wb_ready_o;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TRK_W-1:0] wb_trk_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LINE_W-1:0] wb_line_i;
  input wire [EHN_LINE_W-1:0] wb_data_i;
  input wire wb_poison_i;
  // HN_TMO_MEM (core clock domain): the write timeout in cycles, 0: off
  input wire [REG_DATA_W-1:0] cfg_tmo_mem_i;
  // Fault events: any of them, and per memory port the read side and the write side
  output wire flt_mem_resp_o;
  output wire [N_MEM-1:0] flt_r_valid_o;
  output wire [N_MEM*MIF_FLT_R_KIND_W-1:0] flt_r_kind_o;
  output wire [N_MEM*MEM_ID_W-1:0] flt_r_id_o;  // RID
  output wire [N_MEM-1:0] flt_b_valid_o;
  output wire [N_MEM*MIF_FLT_B_KIND_W-1:0] flt_b_kind_o;
  output wire [N_MEM*MEM_ID_W-1:0] flt_b_id_o;  // BID
  output wire [N_MEM*LINE_W-1:0] flt_b_line_o;  // line of the write (zero for a stray BID)
  output wire [N_MEM*WBB_IDX_W-1:0] flt_b_ent_o;  // buffer entry (zero for a stray BID)
  output wire [N_MEM-1:0] flt_b_tmo_o;  // the write was ended by the timeout (no B)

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
    if (WBB_DEPTH < 4 || WBB_DEPTH > 128 || (1 << WBB_IDX_W) != WBB_DEPTH) begin : g_bad_wbb
      $error("ehn_memif: WBB_DEPTH must be a power of 2 from 4 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Full-line writes: forwarded lines (swb_*) and atomic results (wb_*) take turns as the
  // intake's second input. The pre-arbiter's grant depends only on the two valids (registers
  // of their units) and its own state, so the line reaching the fold and the buffer's CAM
  // passes one 2:1 select; it moves on only when the intake takes the full-line input.
  // -------------------------------------------------------------------------
  wire [           1:0] mi_fl_req;  // [0]: forwarded line, [1]: atomic result
  wire [           1:0] mi_fl_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  mi_fl_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  mi_fl_valid;
  wire [    LINE_W-1:0] mi_fl_line;
  wire [EHN_LINE_W-1:0] mi_fl_data;
  wire                  mi_fl_poison;
  wire [           1:0] mi_in_gnt;

  assign mi_fl_req = {wb_valid_i, swb_valid_i};

  ehn_rr_arb #(
    .N(2)
  ) u_fl_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (mi_fl_req),
    .take_i   (mi_in_gnt[1]),
    .gnt_o    (mi_fl_gnt),
    .gnt_idx_o(mi_fl_gnt_idx)
  );

  assign mi_fl_valid  = |mi_fl_req;
  assign mi_fl_line   = mi_fl_gnt[1] ? wb_line_i : swb_line_i;
  assign mi_fl_data   = mi_fl_gnt[1] ? wb_data_i : swb_data_i;
  assign mi_fl_poison = mi_fl_gnt[1] ? wb_poison_i : swb_poison_i;

  // Address interleave of the two write inputs (doc/units/memory_interface.rst, Address
  // interleave); reads come on the input of their port already.
  wire [PSEL_W-1:0] mi_wr_port;
  wire [PSEL_W-1:0] mi_swb_port;

  ehn_memif_fold #(
    .N_MEM (N_MEM),
    .LINE_W(LINE_W)
  ) u_wr_fold (
    .line_i   (wr_line_i),
    .port_o   (mi_wr_port),
    /* verilator lint_off PINCONNECTEMPTY */
    .port_oh_o()             // the binary port selects the free flag
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ehn_memif_fold #(
    .N_MEM (N_MEM),
    .LINE_W(LINE_W)
  ) u_swb_fold (
    .line_i   (mi_fl_line),
    .port_o   (mi_swb_port),
    /* verilator lint_off PINCONNECTEMPTY */
    .port_oh_o()              // the binary port selects the free flag
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // -------------------------------------------------------------------------
  // Write intake: one write per cycle; the two inputs alternate while both can be taken.
  // A ready depends on the other input's valid (both come from registers of their units).
  // -------------------------------------------------------------------------
  wire [        N_MEM-1:0] mi_free;
  wire [              1:0] mi_in_req;  // [0]: tracker write, [1]: full line (swb or wb)
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     mi_in_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     mi_in_fire;
  wire                     mi_sel_swb;
  wire [       PSEL_W-1:0] mi_in_port;
  wire [   EHN_LINE_W-1:0] mi_in_data;
  wire [EHN_LINE_BE_W-1:0] mi_in_be;
  wire                     mi_in_poison;

  assign mi_in_req = {mi_fl_valid && mi_free[mi_swb_port], wr_valid_i && mi_free[mi_wr_port]};

  ehn_rr_arb #(
    .N(2)
  ) u_in_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (mi_in_req),
    .take_i   (1'b1),
    .gnt_o    (mi_in_gnt),
    .gnt_idx_o(mi_in_gnt_idx)
  );

  assign wr_ready_o   = mi_in_gnt[0];
  assign swb_ready_o  = mi_in_gnt[1] && mi_fl_gnt[0];
  assign wb_ready_o   = mi_in_gnt[1] && mi_fl_gnt[1];
  assign mi_in_fire   = |mi_in_gnt;
  assign mi_sel_swb   = mi_in_gnt[1];
  assign mi_in_port   = mi_sel_swb ? mi_swb_port : mi_wr_port;
  assign mi_in_data   = mi_sel_swb ? mi_fl_data : wd_rd_data_i;
  assign mi_in_be     = mi_sel_swb ? {EHN_LINE_BE_W{1'b1}} : wd_rd_be_i;
  // An I/O PutV carries no poison of its own (AXI4 write data has none); its data and byte
  // enables reach the buffer one cycle late (in_late_i), from the bridge's RAM. wr_poison_i
  // (a Put's data written after a directory error) poisons the write of either source.
  assign mi_in_poison = mi_sel_swb ? mi_fl_poison : ((wd_rd_poison_i && !wr_io_i) || wr_poison_i);

  // The slot select is the tracker's registered request, passed straight to the ingress.
  assign wd_rd_port_o = wr_port_i;
  assign wd_rd_slot_o = wr_slot_i;

  // An I/O PutV's line is read from the bridge in the handshake cycle (the bridge's RAM
  // answers in the next cycle, when the buffer's intake stage A takes it).
  wire mi_in_late;

  assign mi_in_late    = mi_in_gnt[0] && wr_io_i;
  assign io_rd_valid_o = mi_in_late;
  assign io_rd_port_o  = wr_port_i;
  assign io_rd_txnid_o = wr_txnid_i;

  // Slot release and write-done pulses, registered: tracker writes only (a forwarded line
  // holds no slot; direct transfer reports its write-back itself). An I/O PutV holds no
  // ingress slot: it pulses wr_done only.
  reg                     mi_rel_valid_q;
  reg                     mi_done_valid_q;
  reg [   CCP_PORT_W-1:0] mi_rel_port_q;
  reg [CCP_WD_SLOT_W-1:0] mi_rel_slot_q;
  reg [        TRK_W-1:0] mi_done_trk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_rel_valid_q  <= 1'b0;
      mi_done_valid_q <= 1'b0;
    end else begin
      mi_rel_valid_q  <= mi_in_gnt[0] && !wr_io_i;
      mi_done_valid_q <= mi_in_gnt[0];
    end
  end

  always @(posedge clk) begin
    if (mi_in_gnt[0]) begin
      mi_rel_port_q <= wr_port_i;
      mi_rel_slot_q <= wr_slot_i;
      mi_done_trk_q <= wr_trk_i;
    end
  end

  assign wd_rel_valid_o  = mi_rel_valid_q;
  assign wd_rel_port_o   = mi_rel_port_q;
  assign wd_rel_slot_o   = mi_rel_slot_q;
  assign wr_done_valid_o = mi_done_valid_q;
  assign wr_done_trk_o   = mi_done_trk_q;

  // Reads are always taken: every port's queues hold TRK_DEPTH reads.
  assign rd_ready_o      = {N_MEM{1'b1}};

  // -------------------------------------------------------------------------
  // Per memory port: write-back buffer, write channel, read queue and AR, read return
  // -------------------------------------------------------------------------
  wire [N_MEM-1:0] mi_r_flt;
  wire [N_MEM-1:0] mi_b_flt;

  genvar port;
  generate
    for (port = 0; port < N_MEM; port = port + 1) begin : g_port
      wire                        sel_rd;
      wire [           TRK_W-1:0] rd_trk;
      wire [          LINE_W-1:0] rd_line;
      wire                        sel_in;
      wire                        rd_hit;
      wire [       WBB_IDX_W-1:0] rd_hit_idx;
      wire                        rd_lost;
      wire                        pin_dec_valid;
      wire [       WBB_IDX_W-1:0] pin_dec_idx;
      wire                        push_valid;
      wire [       WBB_IDX_W-1:0] push_idx;
      wire                        fin_valid;
      wire [       WBB_IDX_W-1:0] fin_idx;
      wire                        fin_lost;
      wire [       WBB_DEPTH-1:0] ent_newest;
      wire [       WBB_DEPTH-1:0] ent_lost;
      wire [WBB_DEPTH*LINE_W-1:0] ent_line;
      wire                        wch_rd_req;
      wire [       WBB_IDX_W-1:0] wch_rd_idx;
      wire                        wch_rd_gnt;
      wire                        ovl_rd_req;
      wire [       WBB_IDX_W-1:0] ovl_rd_idx;
      wire                        ovl_rd_gnt;
      wire [           ROW_W-1:0] ram_rd_data;

      assign sel_rd  = rd_valid_i[port];
      assign rd_trk  = rd_trk_i[port*TRK_W+:TRK_W];
      assign rd_line = rd_line_i[port*LINE_W+:LINE_W];
      assign sel_in  = mi_in_fire && (mi_in_port == port);

      ehn_memif_wbb #(
        .TRK_DEPTH(TRK_DEPTH),
        .PA_W     (PA_W),
        .WBB_DEPTH(WBB_DEPTH)
      ) u_wbb (
        .clk            (clk),
        .rst_n          (rst_n),
        .trk_line_i     (wr_line_i),
        .swb_line_i     (mi_fl_line),
        .in_valid_i     (sel_in),
        .in_sel_swb_i   (mi_sel_swb),
        .in_data_i      (mi_in_data),
        .in_be_i        (mi_in_be),
        .in_poison_i    (mi_in_poison),
        .in_late_i      (mi_in_late),
        .late_data_i    (io_rd_data_i),
        .late_be_i      (io_rd_be_i),
        .free_o         (mi_free[port]),
        .room_o         (wr_room_o[port]),
        .rd_valid_i     (sel_rd),
        .rd_line_i      (rd_line),
        .rd_hit_o       (rd_hit),
        .rd_hit_idx_o   (rd_hit_idx),
        .rd_lost_o      (rd_lost),
        .pin_dec_valid_i(pin_dec_valid),
        .pin_dec_idx_i  (pin_dec_idx),
        .push_valid_o   (push_valid),
        .push_idx_o     (push_idx),
        .fin_valid_i    (fin_valid),
        .fin_idx_i      (fin_idx),
        .fin_lost_i     (fin_lost),
        .ent_newest_o   (ent_newest),
        .ent_lost_o     (ent_lost),
        .ent_line_o     (ent_line),
        .wch_rd_req_i   (wch_rd_req),
        .wch_rd_idx_i   (wch_rd_idx),
        .wch_rd_gnt_o   (wch_rd_gnt),
        .ovl_rd_req_i   (ovl_rd_req),
        .ovl_rd_idx_i   (ovl_rd_idx),
        .ovl_rd_gnt_o   (ovl_rd_gnt),
        .ram_rd_data_o  (ram_rd_data)
      );

      ehn_memif_wch #(
        .PA_W     (PA_W),
        .WBB_DEPTH(WBB_DEPTH)
      ) u_wch (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_valid_i (push_valid),
        .push_idx_i   (push_idx),
        .ent_newest_i (ent_newest),
        .ent_line_i   (ent_line),
        .cfg_tmo_mem_i(cfg_tmo_mem_i),
        .rd_req_o     (wch_rd_req),
        .rd_idx_o     (wch_rd_idx),
        .rd_gnt_i     (wch_rd_gnt),
        .rd_data_i    (ram_rd_data),
        .fin_valid_o  (fin_valid),
        .fin_idx_o    (fin_idx),
        .fin_lost_o   (fin_lost),
        .flt_valid_o  (mi_b_flt[port]),
        .flt_kind_o   (flt_b_kind_o[port*MIF_FLT_B_KIND_W+:MIF_FLT_B_KIND_W]),
        .flt_id_o     (flt_b_id_o[port*MEM_ID_W+:MEM_ID_W]),
        .flt_line_o   (flt_b_line_o[port*LINE_W+:LINE_W]),
        .flt_ent_o    (flt_b_ent_o[port*WBB_IDX_W+:WBB_IDX_W]),
        .flt_tmo_o    (flt_b_tmo_o[port]),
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

      ehn_memif_rdq #(
        .TRK_DEPTH(TRK_DEPTH),
        .PA_W     (PA_W),
        .RDQ_DEPTH(RDQ_DEPTH)
      ) u_rdq (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid_i   (sel_rd),
        /* verilator lint_off PINCONNECTEMPTY */
        .in_ready_o   (),                                              // never full
        /* verilator lint_on PINCONNECTEMPTY */
        .in_trk_i     (rd_trk),
        .in_line_i    (rd_line),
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

      ehn_memif_rret #(
        .TRK_DEPTH(TRK_DEPTH),
        .PA_W     (PA_W),
        .WBB_DEPTH(WBB_DEPTH)
      ) u_rret (
        .clk            (clk),
        .rst_n          (rst_n),
        .set_valid_i    (sel_rd),
        .set_trk_i      (rd_trk),
        .set_ovl_i      (rd_hit),
        .set_ovl_idx_i  (rd_hit_idx),
        .set_lost_i     (rd_lost),
        .ent_lost_i     (ent_lost),
        .ovl_rd_req_o   (ovl_rd_req),
        .ovl_rd_idx_o   (ovl_rd_idx),
        .ovl_rd_gnt_i   (ovl_rd_gnt),
        .ram_rd_data_i  (ram_rd_data),
        .pin_dec_valid_o(pin_dec_valid),
        .pin_dec_idx_o  (pin_dec_idx),
        .flt_valid_o    (mi_r_flt[port]),
        .flt_kind_o     (flt_r_kind_o[port*MIF_FLT_R_KIND_W+:MIF_FLT_R_KIND_W]),
        .flt_id_o       (flt_r_id_o[port*MEM_ID_W+:MEM_ID_W]),
        .mem_rid_i      (mem_rid_i[port*MEM_ID_W+:MEM_ID_W]),
        .mem_rdata_i    (mem_rdata_i[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .mem_rresp_i    (mem_rresp_i[port*AXI_RESP_W+:AXI_RESP_W]),
        .mem_rlast_i    (mem_rlast_i[port]),
        .mem_rvalid_i   (mem_rvalid_i[port]),
        .mem_rready_o   (mem_rready_o[port]),
        .md_valid_o     (md_valid_o[port]),
        .md_ready_i     (md_ready_i[port]),
        .md_trk_o       (md_trk_o[port*TRK_W+:TRK_W]),
        .md_beat_o      (md_beat_o[port]),
        .md_last_o      (md_last_o[port]),
        .md_data_o      (md_data_o[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .md_poison_o    (md_poison_o[port])
      );
    end
  endgenerate

  assign flt_r_valid_o  = mi_r_flt;
  assign flt_b_valid_o  = mi_b_flt;

  // Any fault event of any port: an OR of the registered events (HN_FLT_STATUS source)
  assign flt_mem_resp_o = |{mi_r_flt, mi_b_flt};

endmodule
