// ehn_top_cover: functional cover points at the external ports of ehn_top (doc/test_plan.rst,
// "Coverage"), bound into it by the bind statement at the end of this file. Each point is a
// cover property over all ports of its kind; a coverage build (dv/run.py --coverage, Verilator
// --coverage-user) counts the cycles in which it holds, and make coverage requires every
// point of dv/coverage/cover_points.csv to have been hit by some test.
// Latency: none (cover points only). Handshakes: observes the valid/ready channels.

module ehn_top_cover (
  clk,
  core_rst_n,
  ccp_req_valid_i,
  ccp_req_ready_o,
  ccp_req_opcode_i,
  ccp_req_crd_i,
  ccp_snp_valid_o,
  ccp_snp_ready_i,
  ccp_snp_opcode_o,
  ccp_hrsp_valid_o,
  ccp_hrsp_ready_i,
  ccp_hrsp_opcode_o,
  ccp_crsp_valid_i,
  ccp_crsp_ready_o,
  ccp_crsp_opcode_i,
  ccp_hdat_valid_o,
  ccp_hdat_ready_i,
  ccp_hdat_grant_o,
  ccp_hdat_poison_o,
  ccp_hdat_err_o,
  ccp_cdat_valid_i,
  ccp_cdat_ready_o,
  ccp_cdat_opcode_i,
  iop_awburst_i,
  iop_awvalid_i,
  iop_awready_o,
  iop_arburst_i,
  iop_arvalid_i,
  iop_arready_o,
  iop_bresp_o,
  iop_bvalid_o,
  iop_bready_i,
  iop_rresp_o,
  iop_rvalid_o,
  iop_rready_i,
  mem_awuser_o,
  mem_awvalid_o,
  mem_awready_i,
  mem_rresp_i,
  mem_rvalid_i,
  mem_rready_o,
  irq_fault_o,
  fault_n_o
);

  parameter N_CCP = 2;
  parameter N_IOP = 1;
  parameter N_MEM = 1;

  `include "ehn_defs.vh"

  input wire clk;
  input wire core_rst_n;
  input wire [N_CCP-1:0] ccp_req_valid_i;
  input wire [N_CCP-1:0] ccp_req_ready_o;
  input wire [N_CCP*CCP_REQ_OPC_W-1:0] ccp_req_opcode_i;
  input wire [N_CCP-1:0] ccp_req_crd_i;
  input wire [N_CCP-1:0] ccp_snp_valid_o;
  input wire [N_CCP-1:0] ccp_snp_ready_i;
  input wire [N_CCP*CCP_SNP_OPC_W-1:0] ccp_snp_opcode_o;
  input wire [N_CCP-1:0] ccp_hrsp_valid_o;
  input wire [N_CCP-1:0] ccp_hrsp_ready_i;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] ccp_hrsp_opcode_o;
  input wire [N_CCP-1:0] ccp_crsp_valid_i;
  input wire [N_CCP-1:0] ccp_crsp_ready_o;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] ccp_crsp_opcode_i;
  input wire [N_CCP-1:0] ccp_hdat_valid_o;
  input wire [N_CCP-1:0] ccp_hdat_ready_i;
  input wire [N_CCP*CCP_GRANT_W-1:0] ccp_hdat_grant_o;
  input wire [N_CCP-1:0] ccp_hdat_poison_o;
  input wire [N_CCP-1:0] ccp_hdat_err_o;
  input wire [N_CCP-1:0] ccp_cdat_valid_i;
  input wire [N_CCP-1:0] ccp_cdat_ready_o;
  input wire [N_CCP*CCP_DAT_OPC_W-1:0] ccp_cdat_opcode_i;
  input wire [N_IOP*AXI_BURST_W-1:0] iop_awburst_i;
  input wire [N_IOP-1:0] iop_awvalid_i;
  input wire [N_IOP-1:0] iop_awready_o;
  input wire [N_IOP*AXI_BURST_W-1:0] iop_arburst_i;
  input wire [N_IOP-1:0] iop_arvalid_i;
  input wire [N_IOP-1:0] iop_arready_o;
  input wire [N_IOP*AXI_RESP_W-1:0] iop_bresp_o;
  input wire [N_IOP-1:0] iop_bvalid_o;
  input wire [N_IOP-1:0] iop_bready_i;
  input wire [N_IOP*AXI_RESP_W-1:0] iop_rresp_o;
  input wire [N_IOP-1:0] iop_rvalid_o;
  input wire [N_IOP-1:0] iop_rready_i;
  input wire [N_MEM*MEM_AWUSER_W-1:0] mem_awuser_o;
  input wire [N_MEM-1:0] mem_awvalid_o;
  input wire [N_MEM-1:0] mem_awready_i;
  input wire [N_MEM*AXI_RESP_W-1:0] mem_rresp_i;
  input wire [N_MEM-1:0] mem_rvalid_i;
  input wire [N_MEM-1:0] mem_rready_o;
  input wire irq_fault_o;
  input wire fault_n_o;

  // Per-port handshakes and decoded opcodes.
  wire    [N_CCP-1:0] req_hs = ccp_req_valid_i & ccp_req_ready_o;
  wire    [N_CCP-1:0] snp_hs = ccp_snp_valid_o & ccp_snp_ready_i;
  wire    [N_CCP-1:0] hrsp_hs = ccp_hrsp_valid_o & ccp_hrsp_ready_i;
  wire    [N_CCP-1:0] crsp_hs = ccp_crsp_valid_i & ccp_crsp_ready_o;
  wire    [N_CCP-1:0] hdat_hs = ccp_hdat_valid_o & ccp_hdat_ready_i;
  wire    [N_CCP-1:0] cdat_hs = ccp_cdat_valid_i & ccp_cdat_ready_o;
  wire    [N_IOP-1:0] iaw_hs = iop_awvalid_i & iop_awready_o;
  wire    [N_IOP-1:0] iar_hs = iop_arvalid_i & iop_arready_o;
  wire    [N_IOP-1:0] ib_hs = iop_bvalid_o & iop_bready_i;
  wire    [N_IOP-1:0] ir_hs = iop_rvalid_o & iop_rready_i;
  wire    [N_MEM-1:0] maw_hs = mem_awvalid_o & mem_awready_i;
  wire    [N_MEM-1:0] mr_hs = mem_rvalid_i & mem_rready_o;

  reg     [N_CCP-1:0] req_op                                        [0:15];
  reg     [N_CCP-1:0] snp_op                                        [ 0:3];
  reg     [N_CCP-1:0] hrsp_op                                       [ 0:7];
  reg     [N_CCP-1:0] crsp_op                                       [ 0:7];
  reg     [N_CCP-1:0] hdat_grant                                    [ 0:7];
  reg     [N_CCP-1:0] cdat_op                                       [ 0:3];
  reg     [N_IOP-1:0] iaw_wrap;
  reg     [N_IOP-1:0] iar_wrap;
  reg     [N_IOP-1:0] ib_err;
  reg     [N_IOP-1:0] ir_err;
  reg     [N_MEM-1:0] mr_err;
  reg     [N_MEM-1:0] maw_poison;
  integer             p;
  integer             k;

  always @* begin
    for (k = 0; k < 16; k = k + 1) begin
      for (p = 0; p < N_CCP; p = p + 1) begin
        req_op[k][p] = req_hs[p] && (32'(ccp_req_opcode_i[p*CCP_REQ_OPC_W+:CCP_REQ_OPC_W]) == k);
      end
    end
    for (k = 0; k < 4; k = k + 1) begin
      for (p = 0; p < N_CCP; p = p + 1) begin
        snp_op[k][p] = snp_hs[p] && (32'(ccp_snp_opcode_o[p*CCP_SNP_OPC_W+:CCP_SNP_OPC_W]) == k);
        cdat_op[k][p] = cdat_hs[p] && (32'(ccp_cdat_opcode_i[p*CCP_DAT_OPC_W+:CCP_DAT_OPC_W]) == k);
      end
    end
    for (k = 0; k < 8; k = k + 1) begin
      for (p = 0; p < N_CCP; p = p + 1) begin
        hrsp_op[k][p] = hrsp_hs[p] && (32'(ccp_hrsp_opcode_o[p*CCP_RSP_OPC_W+:CCP_RSP_OPC_W]) == k);
        crsp_op[k][p] = crsp_hs[p] && (32'(ccp_crsp_opcode_i[p*CCP_RSP_OPC_W+:CCP_RSP_OPC_W]) == k);
        hdat_grant[k][p] = hdat_hs[p] && (32'(ccp_hdat_grant_o[p*CCP_GRANT_W+:CCP_GRANT_W]) == k);
      end
    end
    for (p = 0; p < N_IOP; p = p + 1) begin
      iaw_wrap[p] = iaw_hs[p] && (iop_awburst_i[p*AXI_BURST_W+:AXI_BURST_W] == AXI_BURST_WRAP);
      iar_wrap[p] = iar_hs[p] && (iop_arburst_i[p*AXI_BURST_W+:AXI_BURST_W] == AXI_BURST_WRAP);
      ib_err[p]   = ib_hs[p] && (iop_bresp_o[p*AXI_RESP_W+:AXI_RESP_W] != AXI_RESP_OKAY);
      ir_err[p]   = ir_hs[p] && (iop_rresp_o[p*AXI_RESP_W+:AXI_RESP_W] != AXI_RESP_OKAY);
    end
    for (p = 0; p < N_MEM; p = p + 1) begin
      mr_err[p]     = mr_hs[p] && (mem_rresp_i[p*AXI_RESP_W+:AXI_RESP_W] != AXI_RESP_OKAY);
      maw_poison[p] = maw_hs[p] && mem_awuser_o[p*MEM_AWUSER_W];
    end
  end

  wire off = !core_rst_n;

  // Requests of every opcode, and a resent (credited) request.
  cov_req_gets :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_GETS]);
  cov_req_getm :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_GETM]);
  cov_req_puts :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_PUTS]);
  cov_req_pute :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_PUTE]);
  cov_req_putm :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_PUTM]);
  cov_req_puto :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_PUTO]);
  cov_req_getv :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_GETV]);
  cov_req_putv :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_PUTV]);
  cov_req_atomic :
  cover property (@(posedge clk) disable iff (off) |req_op[REQ_ATOMIC]);
  cov_req_credited :
  cover property (@(posedge clk) disable iff (off) |(req_hs & ccp_req_crd_i));
  // Snoops of every kind, and a snoop and a request on one port in one cycle.
  cov_snp_fwd_gets :
  cover property (@(posedge clk) disable iff (off) |snp_op[SNP_FWD_GETS]);
  cov_snp_fwd_getm :
  cover property (@(posedge clk) disable iff (off) |snp_op[SNP_FWD_GETM]);
  cov_snp_inv :
  cover property (@(posedge clk) disable iff (off) |snp_op[SNP_INV]);
  cov_snp_with_req :
  cover property (@(posedge clk) disable iff (off) |(snp_hs & req_hs));
  // Home responses of every kind.
  cov_rsp_put_ack :
  cover property (@(posedge clk) disable iff (off) |hrsp_op[RSPH_PUT_ACK]);
  cov_rsp_inv_ack :
  cover property (@(posedge clk) disable iff (off) |hrsp_op[RSPH_INV_ACK]);
  cov_rsp_retry :
  cover property (@(posedge clk) disable iff (off) |hrsp_op[RSPH_RETRY]);
  cov_rsp_credit :
  cover property (@(posedge clk) disable iff (off) |hrsp_op[RSPH_CREDIT]);
  cov_rsp_comp :
  cover property (@(posedge clk) disable iff (off) |hrsp_op[RSPH_COMP]);
  cov_rsp_grant :
  cover property (@(posedge clk) disable iff (off) |hrsp_op[RSPH_GRANT]);
  cov_rsp_err :
  cover property (@(posedge clk) disable iff (off) |hrsp_op[RSPH_ERR]);
  // Client responses.
  cov_crsp_inv_ack :
  cover property (@(posedge clk) disable iff (off) |crsp_op[RSPC_INV_ACK]);
  cov_crsp_comp_ack :
  cover property (@(posedge clk) disable iff (off) |crsp_op[RSPC_COMP_ACK]);
  // DATA by grant, poisoned and error data.
  cov_dat_grant_s :
  cover property (@(posedge clk) disable iff (off) |hdat_grant[GRANT_S]);
  cov_dat_grant_e :
  cover property (@(posedge clk) disable iff (off) |hdat_grant[GRANT_E]);
  cov_dat_grant_m :
  cover property (@(posedge clk) disable iff (off) |hdat_grant[GRANT_M]);
  cov_dat_grant_f :
  cover property (@(posedge clk) disable iff (off) |hdat_grant[GRANT_F]);
  cov_dat_grant_v :
  cover property (@(posedge clk) disable iff (off) |hdat_grant[GRANT_V]);
  cov_dat_grant_none :
  cover property (@(posedge clk) disable iff (off) |hdat_grant[GRANT_NONE]);
  cov_dat_poison :
  cover property (@(posedge clk) disable iff (off) |(hdat_hs & ccp_hdat_poison_o));
  cov_dat_err :
  cover property (@(posedge clk) disable iff (off) |(hdat_hs & ccp_hdat_err_o));
  cov_dat_stall :
  cover property (@(posedge clk) disable iff (off) |(ccp_hdat_valid_o & ~ccp_hdat_ready_i));
  // Client data: request data and forwarded clean and dirty lines.
  cov_cdat_wr_data :
  cover property (@(posedge clk) disable iff (off) |cdat_op[DATC_WR_DATA]);
  cov_cdat_snp_clean :
  cover property (@(posedge clk) disable iff (off) |cdat_op[DATC_SNP_CLEAN]);
  cov_cdat_snp_dirty :
  cover property (@(posedge clk) disable iff (off) |cdat_op[DATC_SNP_DIRTY]);
  // I/O ports: WRAP bursts, error responses.
  cov_iop_aw_wrap :
  cover property (@(posedge clk) disable iff (off) |iaw_wrap);
  cov_iop_ar_wrap :
  cover property (@(posedge clk) disable iff (off) |iar_wrap);
  cov_iop_b_err :
  cover property (@(posedge clk) disable iff (off) |ib_err);
  cov_iop_r_err :
  cover property (@(posedge clk) disable iff (off) |ir_err);
  // Memory ports: error responses, poisoned writes.
  cov_mem_r_err :
  cover property (@(posedge clk) disable iff (off) |mr_err);
  cov_mem_aw_poison :
  cover property (@(posedge clk) disable iff (off) |maw_poison);
  // Fault outputs.
  cov_irq_fault :
  cover property (@(posedge clk) disable iff (off) irq_fault_o);
  cov_fault_n :
  cover property (@(posedge clk) disable iff (off) !fault_n_o);

endmodule

bind ehn_top ehn_top_cover #(
  .N_CCP(N_CCP),
  .N_IOP(N_IOP),
  .N_MEM(N_MEM)
) u_ehn_top_cover (
  .clk              (clk),
  .core_rst_n       (core_rst_n),
  .ccp_req_valid_i  (ccp_req_valid_i),
  .ccp_req_ready_o  (ccp_req_ready_o),
  .ccp_req_opcode_i (ccp_req_opcode_i),
  .ccp_req_crd_i    (ccp_req_crd_i),
  .ccp_snp_valid_o  (ccp_snp_valid_o),
  .ccp_snp_ready_i  (ccp_snp_ready_i),
  .ccp_snp_opcode_o (ccp_snp_opcode_o),
  .ccp_hrsp_valid_o (ccp_hrsp_valid_o),
  .ccp_hrsp_ready_i (ccp_hrsp_ready_i),
  .ccp_hrsp_opcode_o(ccp_hrsp_opcode_o),
  .ccp_crsp_valid_i (ccp_crsp_valid_i),
  .ccp_crsp_ready_o (ccp_crsp_ready_o),
  .ccp_crsp_opcode_i(ccp_crsp_opcode_i),
  .ccp_hdat_valid_o (ccp_hdat_valid_o),
  .ccp_hdat_ready_i (ccp_hdat_ready_i),
  .ccp_hdat_grant_o (ccp_hdat_grant_o),
  .ccp_hdat_poison_o(ccp_hdat_poison_o),
  .ccp_hdat_err_o   (ccp_hdat_err_o),
  .ccp_cdat_valid_i (ccp_cdat_valid_i),
  .ccp_cdat_ready_o (ccp_cdat_ready_o),
  .ccp_cdat_opcode_i(ccp_cdat_opcode_i),
  .iop_awburst_i    (iop_awburst_i),
  .iop_awvalid_i    (iop_awvalid_i),
  .iop_awready_o    (iop_awready_o),
  .iop_arburst_i    (iop_arburst_i),
  .iop_arvalid_i    (iop_arvalid_i),
  .iop_arready_o    (iop_arready_o),
  .iop_bresp_o      (iop_bresp_o),
  .iop_bvalid_o     (iop_bvalid_o),
  .iop_bready_i     (iop_bready_i),
  .iop_rresp_o      (iop_rresp_o),
  .iop_rvalid_o     (iop_rvalid_o),
  .iop_rready_i     (iop_rready_i),
  .mem_awuser_o     (mem_awuser_o),
  .mem_awvalid_o    (mem_awvalid_o),
  .mem_awready_i    (mem_awready_i),
  .mem_rresp_i      (mem_rresp_i),
  .mem_rvalid_i     (mem_rvalid_i),
  .mem_rready_o     (mem_rready_o),
  .irq_fault_o      (irq_fault_o),
  .fault_n_o        (fault_n_o)
);
