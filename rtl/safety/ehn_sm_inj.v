// ehn_sm_inj: error injection on the block's inbound links (HN_ERRINJ CCP_PAR on the RSP, DAT
// and snoop-answer links, MEM_RESP, IOP_PROTO), placed in ehn_top between the ports and the
// units that check them, so that each unit's own detector sees the fault.
// While a level is high (from ehn_sm_ctl, one port at most) the port's next message of the
// chosen link is changed as it is offered: the RSP parity bit inverted (link RSP: any message;
// link SNP: an INV_ACK or SNP_ACK, not a COMP_ACK), the DAT control-parity bit inverted (link
// DAT), RRESP forced to SLVERR (MEM_RESP) or ARLOCK forced to 1, an exclusive read (IOP_PROTO).
// The message is unchanged otherwise. inj_done_o is high in the cycle that message's handshake
// completes (valid and ready), and the level drops in the next cycle, so exactly one message
// is changed. The offered message is stable until its handshake, so the change does not
// move while the receiver stalls.
// Depth: one AND and one XOR in front of each changed bit. Latency: none (combinational).
// Handshakes: none of its own; it watches the links' valid and ready.

module ehn_sm_inj (
  link_i,
  inj_link_i,
  inj_mem_i,
  inj_iop_i,
  crsp_valid_i,
  crsp_ready_i,
  crsp_opcode_i,
  crsp_par_i,
  crsp_par_o,
  cdat_valid_i,
  cdat_ready_i,
  cdat_cpar_i,
  cdat_cpar_o,
  mem_rvalid_i,
  mem_rready_i,
  mem_rresp_i,
  mem_rresp_o,
  iop_arvalid_i,
  iop_arready_i,
  iop_arlock_i,
  iop_arlock_o,
  inj_done_o
);

  parameter N_CCP = 8;  // coherent ports
  parameter N_IOP = 4;  // I/O ports
  parameter N_MEM = 2;  // memory ports

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Injection requests (levels from ehn_sm_ctl)
  input wire [ERRINJ_LINK_W-1:0] link_i;  // HN_ERRINJ1.LINK for inj_link_i
  input wire [N_CCP-1:0] inj_link_i;  // CCP_PAR on the RSP, DAT or snoop-answer link
  input wire [N_MEM-1:0] inj_mem_i;  // MEM_RESP on the next R beat
  input wire [N_IOP-1:0] inj_iop_i;  // IOP_PROTO on the next AR
  // Coherent-port RSP link, client to home
  input wire [N_CCP-1:0] crsp_valid_i;
  input wire [N_CCP-1:0] crsp_ready_i;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] crsp_opcode_i;
  input wire [N_CCP-1:0] crsp_par_i;
  output wire [N_CCP-1:0] crsp_par_o;
  // Coherent-port DAT link, client to home (control parity)
  input wire [N_CCP-1:0] cdat_valid_i;
  input wire [N_CCP-1:0] cdat_ready_i;
  input wire [N_CCP-1:0] cdat_cpar_i;
  output wire [N_CCP-1:0] cdat_cpar_o;
  // Memory-port R channel
  input wire [N_MEM-1:0] mem_rvalid_i;
  input wire [N_MEM-1:0] mem_rready_i;
  input wire [N_MEM*AXI_RESP_W-1:0] mem_rresp_i;
  output wire [N_MEM*AXI_RESP_W-1:0] mem_rresp_o;
  // I/O-port AR channel
  input wire [N_IOP-1:0] iop_arvalid_i;
  input wire [N_IOP-1:0] iop_arready_i;
  input wire [N_IOP-1:0] iop_arlock_i;
  output wire [N_IOP-1:0] iop_arlock_o;
  // The changed message's handshake
  output wire inj_done_o;

  wire [N_CCP-1:0] ij_rsp_any;  // link RSP chosen
  wire [N_CCP-1:0] ij_rsp_snp;  // link SNP chosen
  wire [N_CCP-1:0] ij_dat;  // link DAT chosen
  wire [N_CCP-1:0] ij_rsp_flip;  // the offered RSP message is the one changed
  wire [N_CCP-1:0] ij_dat_flip;
  wire [N_MEM-1:0] ij_mem_flip;
  wire [N_IOP-1:0] ij_iop_flip;
  wire [N_CCP-1:0] ij_rsp_is_snp;  // the offered RSP message answers a snoop

  assign ij_rsp_any = (link_i == ERRINJ_LINK_RSP) ? inj_link_i : {N_CCP{1'b0}};
  assign ij_rsp_snp = (link_i == ERRINJ_LINK_SNP) ? inj_link_i : {N_CCP{1'b0}};
  assign ij_dat     = (link_i == ERRINJ_LINK_DAT) ? inj_link_i : {N_CCP{1'b0}};

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_ccp
      wire [CCP_RSP_OPC_W-1:0] opc = crsp_opcode_i[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W];
      assign ij_rsp_is_snp[port] = (opc == RSPC_INV_ACK) || (opc == RSPC_SNP_ACK);
    end
  endgenerate

  assign ij_rsp_flip  = crsp_valid_i & (ij_rsp_any | (ij_rsp_snp & ij_rsp_is_snp));
  assign ij_dat_flip  = cdat_valid_i & ij_dat;
  assign ij_mem_flip  = mem_rvalid_i & inj_mem_i;
  assign ij_iop_flip  = iop_arvalid_i & inj_iop_i;

  assign crsp_par_o   = crsp_par_i ^ ij_rsp_flip;
  assign cdat_cpar_o  = cdat_cpar_i ^ ij_dat_flip;
  assign iop_arlock_o = iop_arlock_i | ij_iop_flip;

  generate
    for (port = 0; port < N_MEM; port = port + 1) begin : g_mem
      assign mem_rresp_o[port*AXI_RESP_W+:AXI_RESP_W] =
          ij_mem_flip[port] ? AXI_RESP_SLVERR : mem_rresp_i[port*AXI_RESP_W+:AXI_RESP_W];
    end
  endgenerate

  assign inj_done_o = |(ij_rsp_flip & crsp_ready_i) || |(ij_dat_flip & cdat_ready_i) ||
                      |(ij_mem_flip & mem_rready_i) || |(ij_iop_flip & iop_arready_i);

endmodule
