// ehn_sm: safety manager (doc/units/safety.rst).
// Fault collector (ehn_sm_flt: HN_FLT_STATUS, HN_FLT_CNTn, HN_FLT_LOG0-2, HN_FLT_OVF,
// irq_fault_o, fault_n_o, automatic isolation), timeout unit (ehn_sm_tmo: per-entry request,
// snoop and memory timeouts) and the HN_ERRINJ / HN_ISO controls (ehn_sm_ctl). The register
// block decodes the registers and passes writes as one-cycle pulses with byte-masked values;
// the register views go back to its read mux. The timeout unit's report is the collector's
// REQ_TMO, SNP_TMO and MEM_TMO record (the flt_*_i records of those three sources are not
// used) and, for SNP and MEM, the error-completion request to the tracker (tmo_err_*).
// Latency: fault event in t: status and log in t+1, irq_fault_o / fault_n_o in t+2. Timer
// due in t: tmo_err_valid_o in t+2, status and log in t+3. Handshakes: none.

module ehn_sm (
  clk,
  rst_n,
  flt_valid_i,
  flt_port_i,
  flt_trk_i,
  flt_loc_i,
  flt_line_i,
  flt_num_i,
  flt_ports_i,
  cfg_flt_en_i,
  cfg_flt_fatal_i,
  cfg_iso_auto_i,
  cfg_tmo_req_i,
  cfg_tmo_snp_i,
  cfg_tmo_mem_i,
  rg_status_clr_i,
  rg_ovf_clr_i,
  rg_lost_clr_i,
  rg_log_clr_i,
  rg_errinj_wr_i,
  rg_errinj_sel_i,
  rg_errinj_port_i,
  cfg_errinj_kind_i,
  cfg_errinj1_i,
  rg_iso_set_i,
  rg_iso_clr_i,
  sm_status_o,
  sm_cnt_o,
  sm_log0_o,
  sm_log1_o,
  sm_log2_o,
  sm_ovf_o,
  sm_lost_o,
  sm_errinj_sel_o,
  sm_errinj_port_o,
  sm_iso_o,
  irq_fault_o,
  fault_n_o,
  tmo_req_start_i,
  tmo_req_stop_i,
  tmo_snp_start_i,
  tmo_snp_stop_i,
  tmo_mem_start_i,
  tmo_mem_stop_i,
  tmo_snp_now_i,
  tmo_snp_rearm_i,
  tmo_mem_arrived_i,
  ent_src_i,
  ent_line_i,
  ent_snp_port_i,
  tmo_err_valid_o,
  tmo_err_kind_o,
  tmo_err_trk_o,
  inj_sf_sgl_o,
  inj_sf_dbl_o,
  inj_sf_done_i,
  inj_ccp_par_o,
  inj_ccp_done_i,
  inj_link_o,
  inj_mem_o,
  inj_iop_o,
  inj_dir_o,
  inj_ext_done_i
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2 from 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter N_MEM = 2;  // memory ports, 1, 2 or 4
  parameter SF_WAYS = 16;  // snoop-filter ways

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  `include "ehn_sm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam integer TMO_SRC_INT = (1 << FLT_REQ_TMO) + (1 << FLT_SNP_TMO) + (1 << FLT_MEM_TMO);
  localparam [FLT_N-1:0] TMO_SRC = TMO_SRC_INT[FLT_N-1:0];

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Fault records, one per source and cycle (REQ_TMO, SNP_TMO, MEM_TMO unused)
  input wire [FLT_N-1:0] flt_valid_i;
  input wire [FLT_N*SRC_W-1:0] flt_port_i;
  input wire [FLT_N*TRK_W-1:0] flt_trk_i;
  input wire [FLT_N*FLT_LOC_W-1:0] flt_loc_i;  // {ASET, WAY}
  input wire [FLT_N*LINE_W-1:0] flt_line_i;
  input wire [FLT_N*FLT_NUM_W-1:0] flt_num_i;  // events of the source in the cycle
  input wire [FLT_N*N_CCP-1:0] flt_ports_i;  // coherent ports named as faulty clients
  // Configuration (from the register block)
  input wire [FLT_N-1:0] cfg_flt_en_i;
  input wire [FLT_N-1:0] cfg_flt_fatal_i;
  input wire cfg_iso_auto_i;
  input wire [REG_DATA_W-1:0] cfg_tmo_req_i;
  input wire [REG_DATA_W-1:0] cfg_tmo_snp_i;
  input wire [REG_DATA_W-1:0] cfg_tmo_mem_i;
  // Register writes (from the register block, one-cycle pulses, byte-masked values)
  input wire [FLT_N-1:0] rg_status_clr_i;
  input wire rg_ovf_clr_i;
  input wire [FLT_N-1:0] rg_lost_clr_i;
  input wire rg_log_clr_i;
  input wire rg_errinj_wr_i;
  input wire [ERRINJ_SEL_W-1:0] rg_errinj_sel_i;
  input wire [ERRINJ_PORT_W-1:0] rg_errinj_port_i;
  input wire [ERRINJ_KIND_W-1:0] cfg_errinj_kind_i;  // HN_ERRINJ.KIND
  input wire [REG_DATA_W-1:0] cfg_errinj1_i;  // HN_ERRINJ1
  input wire [N_CCP-1:0] rg_iso_set_i;
  input wire [N_CCP-1:0] rg_iso_clr_i;
  // Register views (to the register block)
  output wire [FLT_N-1:0] sm_status_o;
  output wire [FLT_N*FLT_CNT_W-1:0] sm_cnt_o;
  output wire [REG_DATA_W-1:0] sm_log0_o;
  output wire [REG_DATA_W-1:0] sm_log1_o;
  output wire [REG_DATA_W-1:0] sm_log2_o;
  output wire sm_ovf_o;
  output wire [FLT_N-1:0] sm_lost_o;
  output wire [ERRINJ_SEL_W-1:0] sm_errinj_sel_o;
  output wire [ERRINJ_PORT_W-1:0] sm_errinj_port_o;
  output wire [N_CCP-1:0] sm_iso_o;  // HN_ISO: isolated coherent ports
  // Fault outputs
  output wire irq_fault_o;
  output wire fault_n_o;
  // Timeout events and per-entry records (from the tracker and the snoop unit)
  input wire [TRK_DEPTH-1:0] tmo_req_start_i;
  input wire [TRK_DEPTH-1:0] tmo_req_stop_i;
  input wire [TRK_DEPTH-1:0] tmo_snp_start_i;
  input wire [TRK_DEPTH-1:0] tmo_snp_stop_i;
  input wire [TRK_DEPTH-1:0] tmo_mem_start_i;
  input wire [TRK_DEPTH-1:0] tmo_mem_stop_i;
  input wire [TRK_DEPTH-1:0] tmo_snp_now_i;  // level: snoop timer due at once (isolated target)
  // Direct transfer: a forwarded line committed restarts a running snoop timer (event); a
  // memory line complete holds its entry's memory timer stopped (level)
  input wire [TRK_DEPTH-1:0] tmo_snp_rearm_i;
  input wire [TRK_DEPTH-1:0] tmo_mem_arrived_i;
  input wire [TRK_DEPTH*SRC_W-1:0] ent_src_i;
  input wire [TRK_DEPTH*LINE_W-1:0] ent_line_i;
  input wire [TRK_DEPTH*SRC_W-1:0] ent_snp_port_i;
  // Error completion request to the tracker (SNP and MEM timeouts; pulse, no ready)
  output wire tmo_err_valid_o;
  output wire [TMO_KIND_W-1:0] tmo_err_kind_o;
  output wire [TRK_W-1:0] tmo_err_trk_o;
  // Error injection (levels until done)
  output wire inj_sf_sgl_o;
  output wire inj_sf_dbl_o;
  input wire inj_sf_done_i;
  output wire [N_CCP-1:0] inj_ccp_par_o;  // REQ link
  input wire [N_CCP-1:0] inj_ccp_done_i;
  output wire [N_CCP-1:0] inj_link_o;  // RSP, DAT or snoop-answer link (HN_ERRINJ1.LINK)
  output wire [N_MEM-1:0] inj_mem_o;  // MEM_RESP
  output wire [N_IOP-1:0] inj_iop_o;  // IOP_PROTO
  output wire inj_dir_o;  // DIR_STATE
  input wire inj_ext_done_i;  // one of the four above was applied

  // -------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------
  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_sm: N_CCP must be 1 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_sm: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_sm: PA_W must be 32 to 52");
    end
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_sm: N_IOP must be 1 to 8");
    end
    if (N_MEM != 1 && N_MEM != 2 && N_MEM != 4) begin : g_bad_n_mem
      $error("ehn_sm: N_MEM must be 1, 2 or 4");
    end
    if (SF_WAYS < 2 || SF_WAYS > 16) begin : g_bad_ways
      $error("ehn_sm: SF_WAYS must be 2 to 16");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Timeout unit
  // -------------------------------------------------------------------------
  wire [ TMO_KINDS-1:0] sm_inj_tmo;
  wire [ TRK_DEPTH-1:0] sm_inj_tmo_ent;
  wire                  sm_inj_tmo_done;
  wire                  sm_rpt_valid;
  wire [TMO_KIND_W-1:0] sm_rpt_kind;
  wire [     TRK_W-1:0] sm_rpt_trk;
  wire [     SRC_W-1:0] sm_rpt_port;
  wire [    LINE_W-1:0] sm_rpt_line;

  ehn_sm_tmo #(
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_tmo (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_tmo_req_i    (cfg_tmo_req_i),
    .cfg_tmo_snp_i    (cfg_tmo_snp_i),
    .cfg_tmo_mem_i    (cfg_tmo_mem_i),
    .tmo_req_start_i  (tmo_req_start_i),
    .tmo_req_stop_i   (tmo_req_stop_i),
    .tmo_snp_start_i  (tmo_snp_start_i),
    .tmo_snp_stop_i   (tmo_snp_stop_i),
    .tmo_mem_start_i  (tmo_mem_start_i),
    .tmo_mem_stop_i   (tmo_mem_stop_i),
    .tmo_snp_now_i    (tmo_snp_now_i),
    .tmo_snp_rearm_i  (tmo_snp_rearm_i),
    .tmo_mem_arrived_i(tmo_mem_arrived_i),
    .ent_src_i        (ent_src_i),
    .ent_line_i       (ent_line_i),
    .ent_snp_port_i   (ent_snp_port_i),
    .inj_tmo_i        (sm_inj_tmo),
    .inj_tmo_ent_i    (sm_inj_tmo_ent),
    .inj_tmo_done_o   (sm_inj_tmo_done),
    .rpt_valid_o      (sm_rpt_valid),
    .rpt_kind_o       (sm_rpt_kind),
    .rpt_trk_o        (sm_rpt_trk),
    .rpt_port_o       (sm_rpt_port),
    .rpt_line_o       (sm_rpt_line)
  );

  assign tmo_err_valid_o = sm_rpt_valid && (sm_rpt_kind != TMO_REQ);
  assign tmo_err_kind_o  = sm_rpt_kind;
  assign tmo_err_trk_o   = sm_rpt_trk;

  // -------------------------------------------------------------------------
  // Collector records: the timeout sources come from the timeout unit
  // -------------------------------------------------------------------------
  reg     [          FLT_N-1:0] sm_flt_valid;
  reg     [    FLT_N*SRC_W-1:0] sm_flt_port;
  reg     [    FLT_N*TRK_W-1:0] sm_flt_trk;
  reg     [FLT_N*FLT_LOC_W-1:0] sm_flt_loc;
  reg     [   FLT_N*LINE_W-1:0] sm_flt_line;
  reg     [FLT_N*FLT_NUM_W-1:0] sm_flt_num;
  reg     [    FLT_N*N_CCP-1:0] sm_flt_ports;
  reg     [          N_CCP-1:0] sm_rpt_ports;  // the silent target of a snoop timeout
  integer                       src_m;
  integer                       port_m;

  always @* begin
    sm_rpt_ports = {N_CCP{1'b0}};
    for (port_m = 0; port_m < N_CCP; port_m = port_m + 1) begin
      sm_rpt_ports[port_m] = (sm_rpt_port == port_m[SRC_W-1:0]);
    end
  end

  always @* begin
    sm_flt_valid              = flt_valid_i & ~TMO_SRC;
    sm_flt_port               = flt_port_i;
    sm_flt_trk                = flt_trk_i;
    sm_flt_loc                = flt_loc_i;
    sm_flt_line               = flt_line_i;
    sm_flt_num                = flt_num_i;
    sm_flt_ports              = flt_ports_i;
    sm_flt_valid[FLT_REQ_TMO] = sm_rpt_valid && (sm_rpt_kind == TMO_REQ);
    sm_flt_valid[FLT_SNP_TMO] = sm_rpt_valid && (sm_rpt_kind == TMO_SNP);
    sm_flt_valid[FLT_MEM_TMO] = sm_rpt_valid && (sm_rpt_kind == TMO_MEM);
    for (src_m = 0; src_m < FLT_N; src_m = src_m + 1) begin
      if (TMO_SRC[src_m]) begin
        sm_flt_port[src_m*SRC_W+:SRC_W]        = sm_rpt_port;
        sm_flt_trk[src_m*TRK_W+:TRK_W]         = sm_rpt_trk;
        sm_flt_loc[src_m*FLT_LOC_W+:FLT_LOC_W] = {FLT_LOC_W{1'b0}};
        sm_flt_line[src_m*LINE_W+:LINE_W]      = sm_rpt_line;
        sm_flt_num[src_m*FLT_NUM_W+:FLT_NUM_W] = {{(FLT_NUM_W - 1) {1'b0}}, 1'b1};
        sm_flt_ports[src_m*N_CCP+:N_CCP]       = {N_CCP{1'b0}};
      end
    end
    // The timeout unit's port of a snoop timeout is the silent coherent target.
    sm_flt_ports[FLT_SNP_TMO*N_CCP+:N_CCP] = sm_rpt_ports;
  end

  // -------------------------------------------------------------------------
  // Fault collector
  // -------------------------------------------------------------------------
  wire [N_CCP-1:0] sm_iso_set;

  ehn_sm_flt #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_flt (
    .clk            (clk),
    .rst_n          (rst_n),
    .flt_valid_i    (sm_flt_valid),
    .flt_port_i     (sm_flt_port),
    .flt_trk_i      (sm_flt_trk),
    .flt_loc_i      (sm_flt_loc),
    .flt_line_i     (sm_flt_line),
    .flt_num_i      (sm_flt_num),
    .flt_ports_i    (sm_flt_ports),
    .cfg_flt_en_i   (cfg_flt_en_i),
    .cfg_flt_fatal_i(cfg_flt_fatal_i),
    .cfg_iso_auto_i (cfg_iso_auto_i),
    .rg_status_clr_i(rg_status_clr_i),
    .rg_ovf_clr_i   (rg_ovf_clr_i),
    .rg_lost_clr_i  (rg_lost_clr_i),
    .rg_log_clr_i   (rg_log_clr_i),
    .status_o       (sm_status_o),
    .cnt_o          (sm_cnt_o),
    .log0_o         (sm_log0_o),
    .log1_o         (sm_log1_o),
    .log2_o         (sm_log2_o),
    .ovf_o          (sm_ovf_o),
    .lost_o         (sm_lost_o),
    .iso_set_o      (sm_iso_set),
    .irq_fault_o    (irq_fault_o),
    .fault_n_o      (fault_n_o)
  );

  // -------------------------------------------------------------------------
  // Error injection and isolation
  // -------------------------------------------------------------------------
  ehn_sm_ctl #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .N_MEM    (N_MEM),
    .SF_WAYS  (SF_WAYS),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_ctl (
    .clk              (clk),
    .rst_n            (rst_n),
    .rg_errinj_wr_i   (rg_errinj_wr_i),
    .rg_errinj_sel_i  (rg_errinj_sel_i),
    .rg_errinj_port_i (rg_errinj_port_i),
    .cfg_errinj_kind_i(cfg_errinj_kind_i),
    .cfg_errinj1_i    (cfg_errinj1_i),
    .rg_iso_set_i     (rg_iso_set_i),
    .rg_iso_clr_i     (rg_iso_clr_i),
    .iso_set_i        (sm_iso_set),
    .errinj_sel_o     (sm_errinj_sel_o),
    .errinj_port_o    (sm_errinj_port_o),
    .iso_o            (sm_iso_o),
    .inj_sf_sgl_o     (inj_sf_sgl_o),
    .inj_sf_dbl_o     (inj_sf_dbl_o),
    .inj_sf_done_i    (inj_sf_done_i),
    .inj_ccp_par_o    (inj_ccp_par_o),
    .inj_ccp_done_i   (inj_ccp_done_i),
    .inj_tmo_o        (sm_inj_tmo),
    .inj_tmo_ent_o    (sm_inj_tmo_ent),
    .inj_tmo_done_i   (sm_inj_tmo_done),
    .inj_link_o       (inj_link_o),
    .inj_mem_o        (inj_mem_o),
    .inj_iop_o        (inj_iop_o),
    .inj_dir_o        (inj_dir_o),
    .inj_ext_done_i   (inj_ext_done_i)
  );

endmodule
