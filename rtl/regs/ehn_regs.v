// ehn_regs: register block, APB4 slave on apb_pclk with the register file on clk.
// Each APB access is offered to the request/response crossing ehn_cdc_rr as {write, addr,
// wdata, strb} straight from the APB signals (stable for the whole transfer), is executed by
// the core-side register file (ehn_regs_core), and its response {err, rdata} is held by the
// crossing and shown on PRDATA / PSLVERR with PREADY until the access phase ends. The crossing
// is the only path between the domains; each side resets only with its own reset, and the
// crossing keeps them consistent when one is reset alone (an access in flight is completed
// once or answered PSLVERR). Everything the core sees (cfg_*, the rg_* write pulses to the
// safety manager) is core-domain logic; the safety manager's registers are read through its
// views (sm_*_i). Register map: doc/registers.rst, rtl/include/ehn_regmap.vh.
// Latency: the crossing's two levels, two to three edges of the receiving clock each, and three
// core cycles: about 7 APB cycles at 100/500 MHz (doc/units/register_block.rst).
// Handshakes: APB4; one access at a time.

module ehn_regs (
  apb_pclk,
  apb_rst_n,
  apb_psel_i,
  apb_penable_i,
  apb_pwrite_i,
  apb_paddr_i,
  apb_pwdata_i,
  apb_pstrb_i,
  apb_pprot_i,
  apb_prdata_o,
  apb_pready_o,
  apb_pslverr_o,
  clk,
  rst_n,
  cfg_en_o,
  cfg_proto_o,
  cfg_port_class_o,
  cfg_port_weight_o,
  cfg_tmo_snp_o,
  cfg_tmo_req_o,
  cfg_tmo_mem_o,
  cfg_tmo_ing_o,
  cfg_flt_en_o,
  cfg_flt_fatal_o,
  cfg_iso_auto_o,
  st_idle_i,
  st_sweep_busy_i,
  st_sweep_left_i,
  st_crd_busy_i,
  rg_status_clr_o,
  rg_ovf_clr_o,
  rg_lost_clr_o,
  rg_log_clr_o,
  rg_errinj_wr_o,
  rg_errinj_sel_o,
  rg_errinj_port_o,
  cfg_errinj_kind_o,
  cfg_errinj1_o,
  rg_iso_set_o,
  rg_iso_clr_o,
  rg_port_srst_o,
  rg_sf_clr_o,
  rg_sf_clr_set_o,
  rg_sf_clr_way_o,
  st_sf_clr_busy_i,
  sm_status_i,
  sm_log0_i,
  sm_log1_i,
  sm_log2_i,
  sm_ovf_i,
  sm_lost_i,
  sm_cnt_i,
  sm_errinj_sel_i,
  sm_errinj_port_i,
  sm_iso_i
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter N_MEM = 2;  // memory ports, 1, 2 or 4
  parameter TRK_DEPTH = 128;  // tracker entries
  parameter SF_SETS = 2048;  // snoop-filter sets
  parameter SF_WAYS = 16;  // snoop-filter ways
  parameter IOP_DATA_W = 128;  // I/O port data width, 64 or 128
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter [N_CCP-1:0] CCP_RC_MASK = {N_CCP{1'b0}};  // reset CLASS of each port

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STRB_W = REG_DATA_W / 8;
  localparam REQ_W = 1 + REG_ADDR_W + REG_DATA_W + STRB_W;  // {write, addr, wdata, strb}
  localparam RSP_W = 1 + REG_DATA_W;  // {err, rdata}

  // APB clock and reset (reset released synchronously to apb_pclk); resets the APB side only
  input wire apb_pclk;
  input wire apb_rst_n;
  // APB4 slave
  input wire apb_psel_i;
  input wire apb_penable_i;
  input wire apb_pwrite_i;
  input wire [REG_ADDR_W-1:0] apb_paddr_i;
  input wire [REG_DATA_W-1:0] apb_pwdata_i;
  input wire [STRB_W-1:0] apb_pstrb_i;
  input wire [2:0] apb_pprot_i;
  output wire [REG_DATA_W-1:0] apb_prdata_o;
  output wire apb_pready_o;
  output wire apb_pslverr_o;
  // Core clock and reset; resets the core side and every register
  input wire clk;
  input wire rst_n;
  // Configuration (core domain, registered)
  output wire cfg_en_o;
  output wire [PROTO_W-1:0] cfg_proto_o;
  output wire [N_CCP-1:0] cfg_port_class_o;
  output wire [N_CCP*PORT_WEIGHT_W-1:0] cfg_port_weight_o;
  output wire [REG_DATA_W-1:0] cfg_tmo_snp_o;
  output wire [REG_DATA_W-1:0] cfg_tmo_req_o;
  output wire [REG_DATA_W-1:0] cfg_tmo_mem_o;
  output wire [TMO_ING_W-1:0] cfg_tmo_ing_o;
  output wire [FLT_N-1:0] cfg_flt_en_o;
  output wire [FLT_N-1:0] cfg_flt_fatal_o;
  output wire cfg_iso_auto_o;
  // Status (core domain): unit occupancy (bit i = HN_STATUS bit i + 1), isolation sweep,
  // per-port credit status
  input wire [HN_STATUS_UNITS_W-1:0] st_idle_i;
  input wire st_sweep_busy_i;
  input wire [SWEEP_LEFT_W-1:0] st_sweep_left_i;
  input wire [N_CCP-1:0] st_crd_busy_i;
  // Writes to the safety manager's registers (core domain, decode-cycle pulses)
  output wire [FLT_N-1:0] rg_status_clr_o;
  output wire rg_ovf_clr_o;
  output wire [FLT_N-1:0] rg_lost_clr_o;
  output wire rg_log_clr_o;
  output wire rg_errinj_wr_o;
  output wire [ERRINJ_SEL_W-1:0] rg_errinj_sel_o;
  output wire [ERRINJ_PORT_W-1:0] rg_errinj_port_o;
  output wire [ERRINJ_KIND_W-1:0] cfg_errinj_kind_o;  // HN_ERRINJ.KIND
  output wire [REG_DATA_W-1:0] cfg_errinj1_o;  // HN_ERRINJ1
  output wire [N_CCP-1:0] rg_iso_set_o;
  output wire [N_CCP-1:0] rg_iso_clr_o;
  output wire [N_CCP-1:0] rg_port_srst_o;  // HN_PORTRST (pulse)
  output wire rg_sf_clr_o;  // HN_SF_CLR written (pulse), with its SET and WAY
  output wire [SF_CLR_SET_W-1:0] rg_sf_clr_set_o;
  output wire [SF_CLR_WAY_W-1:0] rg_sf_clr_way_o;
  input wire st_sf_clr_busy_i;  // HN_SF_CLR.BUSY
  // Views of the safety manager's registers (core domain)
  input wire [FLT_N-1:0] sm_status_i;
  input wire [REG_DATA_W-1:0] sm_log0_i;
  input wire [REG_DATA_W-1:0] sm_log1_i;
  input wire [REG_DATA_W-1:0] sm_log2_i;
  input wire sm_ovf_i;
  input wire [FLT_N-1:0] sm_lost_i;
  input wire [FLT_N*FLT_CNT_W-1:0] sm_cnt_i;
  input wire [ERRINJ_SEL_W-1:0] sm_errinj_sel_i;
  input wire [ERRINJ_PORT_W-1:0] sm_errinj_port_i;
  input wire [N_CCP-1:0] sm_iso_i;

  // -------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------
  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_regs: N_CCP must be 1 to 16");
    end
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_regs: N_IOP must be 1 to 8");
    end
    if (N_MEM != 1 && N_MEM != 2 && N_MEM != 4) begin : g_bad_n_mem
      $error("ehn_regs: N_MEM must be 1, 2 or 4");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << $clog2(TRK_DEPTH)) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_regs: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (SF_SETS < 16 || SF_SETS > 4096 || (1 << $clog2(SF_SETS)) != SF_SETS) begin : g_bad_sets
      $error("ehn_regs: SF_SETS must be a power of 2 from 16 to 4096");
    end
    if (SF_WAYS < 2 || SF_WAYS > 16 || (1 << $clog2(SF_WAYS)) != SF_WAYS) begin : g_bad_ways
      $error("ehn_regs: SF_WAYS must be a power of 2 from 2 to 16");
    end
    if (IOP_DATA_W != 64 && IOP_DATA_W != 128) begin : g_bad_iop_w
      $error("ehn_regs: IOP_DATA_W must be 64 or 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_regs: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // APB side and the crossing
  // -------------------------------------------------------------------------
  // The APB signals are stable from the setup cycle until PREADY, so the crossing takes the
  // request word straight from them while PSEL is high (it takes one per transfer: it stays
  // busy until its response is taken), and holds the response until the access phase sees
  // PREADY. PREADY is the crossing's registered response-valid.
  wire             rg_rsp_valid;
  wire [RSP_W-1:0] rg_rsp_data;
  wire             rg_rsp_abort;
  wire             rg_req_ready;
  wire             rg_core_req_valid;
  wire             rg_core_req_ready;
  wire [REQ_W-1:0] rg_core_req_data;
  wire             rg_core_rsp_valid;
  wire             rg_core_rsp_ready;
  wire [RSP_W-1:0] rg_core_rsp_data;

  ehn_cdc_rr #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W)
  ) u_cdc (
    .src_clk        (apb_pclk),
    .src_rst_n      (apb_rst_n),
    .src_req_valid_i(apb_psel_i),
    .src_req_ready_o(rg_req_ready),
    .src_req_data_i ({apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i}),
    .src_rsp_valid_o(rg_rsp_valid),
    .src_rsp_ready_i(apb_psel_i && apb_penable_i),
    .src_rsp_data_o (rg_rsp_data),
    .src_rsp_abort_o(rg_rsp_abort),
    .dst_clk        (clk),
    .dst_rst_n      (rst_n),
    .dst_req_valid_o(rg_core_req_valid),
    .dst_req_ready_i(rg_core_req_ready),
    .dst_req_data_o (rg_core_req_data),
    .dst_rsp_valid_i(rg_core_rsp_valid),
    .dst_rsp_ready_o(rg_core_rsp_ready),
    .dst_rsp_data_i (rg_core_rsp_data)
  );

  // An abort (the core domain in reset) reads as an error with zero data.
  assign apb_pready_o  = rg_rsp_valid;
  assign apb_prdata_o  = rg_rsp_data[REG_DATA_W-1:0];
  assign apb_pslverr_o = rg_rsp_valid && (rg_rsp_data[REG_DATA_W] || rg_rsp_abort);

  // PPROT carries no meaning for this register map (no secure or privileged registers); the
  // request handshake needs no action here.
  wire rg_unused;
  assign rg_unused = ^{apb_pprot_i, rg_req_ready};

  // -------------------------------------------------------------------------
  // Core-side register file
  // -------------------------------------------------------------------------
  ehn_regs_core #(
    .N_CCP      (N_CCP),
    .N_IOP      (N_IOP),
    .N_MEM      (N_MEM),
    .TRK_DEPTH  (TRK_DEPTH),
    .SF_SETS    (SF_SETS),
    .SF_WAYS    (SF_WAYS),
    .IOP_DATA_W (IOP_DATA_W),
    .PA_W       (PA_W),
    .CCP_RC_MASK(CCP_RC_MASK)
  ) u_core (
    .clk              (clk),
    .rst_n            (rst_n),
    .req_valid_i      (rg_core_req_valid),
    .req_ready_o      (rg_core_req_ready),
    .req_data_i       (rg_core_req_data),
    .rsp_valid_o      (rg_core_rsp_valid),
    .rsp_ready_i      (rg_core_rsp_ready),
    .rsp_data_o       (rg_core_rsp_data),
    .cfg_en_o         (cfg_en_o),
    .cfg_proto_o      (cfg_proto_o),
    .cfg_port_class_o (cfg_port_class_o),
    .cfg_port_weight_o(cfg_port_weight_o),
    .cfg_tmo_snp_o    (cfg_tmo_snp_o),
    .cfg_tmo_req_o    (cfg_tmo_req_o),
    .cfg_tmo_mem_o    (cfg_tmo_mem_o),
    .cfg_tmo_ing_o    (cfg_tmo_ing_o),
    .cfg_flt_en_o     (cfg_flt_en_o),
    .cfg_flt_fatal_o  (cfg_flt_fatal_o),
    .cfg_iso_auto_o   (cfg_iso_auto_o),
    .st_idle_i        (st_idle_i),
    .st_sweep_busy_i  (st_sweep_busy_i),
    .st_sweep_left_i  (st_sweep_left_i),
    .st_crd_busy_i    (st_crd_busy_i),
    .rg_status_clr_o  (rg_status_clr_o),
    .rg_ovf_clr_o     (rg_ovf_clr_o),
    .rg_lost_clr_o    (rg_lost_clr_o),
    .rg_log_clr_o     (rg_log_clr_o),
    .rg_errinj_wr_o   (rg_errinj_wr_o),
    .rg_errinj_sel_o  (rg_errinj_sel_o),
    .rg_errinj_port_o (rg_errinj_port_o),
    .cfg_errinj_kind_o(cfg_errinj_kind_o),
    .cfg_errinj1_o    (cfg_errinj1_o),
    .rg_iso_set_o     (rg_iso_set_o),
    .rg_iso_clr_o     (rg_iso_clr_o),
    .rg_port_srst_o   (rg_port_srst_o),
    .rg_sf_clr_o      (rg_sf_clr_o),
    .rg_sf_clr_set_o  (rg_sf_clr_set_o),
    .rg_sf_clr_way_o  (rg_sf_clr_way_o),
    .st_sf_clr_busy_i (st_sf_clr_busy_i),
    .sm_status_i      (sm_status_i),
    .sm_log0_i        (sm_log0_i),
    .sm_log1_i        (sm_log1_i),
    .sm_log2_i        (sm_log2_i),
    .sm_ovf_i         (sm_ovf_i),
    .sm_lost_i        (sm_lost_i),
    .sm_cnt_i         (sm_cnt_i),
    .sm_errinj_sel_i  (sm_errinj_sel_i),
    .sm_errinj_port_i (sm_errinj_port_i),
    .sm_iso_i         (sm_iso_i)
  );

endmodule
