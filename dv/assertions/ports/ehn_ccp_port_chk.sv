// ehn_ccp_port_chk: protocol checker for one coherent port, its six links
// (doc/coherent_port.rst): REQ and the client's RSP and DAT (handshake and beat order), SNP
// and the home's RSP and DAT (also parity, legal opcodes, hid below TRK_DEPTH). Field checks
// the link checker cannot state: SNP addresses are line aligned; a home RSP other than GRANT
// carries grant, ack count and hid 0; DATA grants are GRANT_S .. GRANT_NONE; an ack count
// counts Invs to clients other than the requester, so it is below N_CCP.
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q): before it,
// under random initial state, rst_n and the design's outputs hold arbitrary values.
// Latency: none (checker only). Handshakes: observes six valid/ready links.

module ehn_ccp_port_chk (
  clk,
  rst_n,
  req_valid,
  req_ready,
  req_opcode,
  req_txnid,
  req_addr,
  req_aop,
  req_asize,
  req_crd,
  req_par,
  snp_valid,
  snp_ready,
  snp_opcode,
  snp_hid,
  snp_addr,
  snp_par,
  hrsp_valid,
  hrsp_ready,
  hrsp_opcode,
  hrsp_txnid,
  hrsp_hid,
  hrsp_grant,
  hrsp_ack_cnt,
  hrsp_par,
  crsp_valid,
  crsp_ready,
  crsp_opcode,
  crsp_hid,
  crsp_par,
  hdat_valid,
  hdat_ready,
  hdat_opcode,
  hdat_txnid,
  hdat_hid,
  hdat_grant,
  hdat_ack_cnt,
  hdat_beat,
  hdat_data,
  hdat_poison,
  hdat_err,
  hdat_dpar,
  hdat_cpar,
  cdat_valid,
  cdat_ready,
  cdat_opcode,
  cdat_id,
  cdat_beat,
  cdat_data,
  cdat_be,
  cdat_poison,
  cdat_dpar,
  cdat_cpar
);

  parameter N_CCP = 8;  // coherent ports: an ack count is below N_CCP
  parameter PA_W = 40;  // physical address width
  parameter TRK_DEPTH = 128;  // tracker entries: home IDs are below this

  `include "ehn_defs.vh"

  localparam REQ_CTRL_W = CCP_REQ_OPC_W + CCP_TXN_W + PA_W + CCP_AOP_W + CCP_ASIZE_W + 1;
  localparam SNP_CTRL_W = CCP_SNP_OPC_W + CCP_HID_W + PA_W;
  localparam HRSP_CTRL_W = CCP_RSP_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W;
  localparam CRSP_CTRL_W = CCP_RSP_OPC_W + CCP_HID_W;
  localparam HDAT_CTRL_W = CCP_DAT_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W
                           + EHN_BEAT_IDX_W + 2;
  localparam CDAT_CTRL_W = CCP_DAT_OPC_W + CCP_HID_W + EHN_BEAT_IDX_W + EHN_BEAT_BE_W + 1;
  localparam [CCP_ACK_W-1:0] ACK_LIM = N_CCP[CCP_ACK_W-1:0];
  localparam HDAT_ID_W = CCP_DAT_OPC_W + CCP_TXN_W + CCP_HID_W;
  localparam CDAT_ID_W = CCP_DAT_OPC_W + CCP_HID_W;
  // Legal opcodes per link, bit n for opcode n (rtl/include/ehn_defs.vh)
  localparam [15:0] SNP_LEGAL  = (16'd1 << SNP_FWD_GETS) | (16'd1 << SNP_FWD_GETM)
                                 | (16'd1 << SNP_INV);
  localparam [15:0] HRSP_LEGAL = (16'd1 << RSPH_PUT_ACK) | (16'd1 << RSPH_INV_ACK)
                                 | (16'd1 << RSPH_RETRY) | (16'd1 << RSPH_CREDIT)
                                 | (16'd1 << RSPH_COMP) | (16'd1 << RSPH_GRANT)
                                 | (16'd1 << RSPH_ERR);
  localparam [15:0] HDAT_LEGAL = 16'd1 << DATH_DATA;

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // REQ, client to home
  input wire req_valid;
  input wire req_ready;
  input wire [CCP_REQ_OPC_W-1:0] req_opcode;
  input wire [CCP_TXN_W-1:0] req_txnid;
  input wire [PA_W-1:0] req_addr;
  input wire [CCP_AOP_W-1:0] req_aop;
  input wire [CCP_ASIZE_W-1:0] req_asize;
  input wire req_crd;
  input wire req_par;
  // SNP, home to client
  input wire snp_valid;
  input wire snp_ready;
  input wire [CCP_SNP_OPC_W-1:0] snp_opcode;
  input wire [CCP_HID_W-1:0] snp_hid;
  input wire [PA_W-1:0] snp_addr;
  input wire snp_par;
  // RSP, home to client
  input wire hrsp_valid;
  input wire hrsp_ready;
  input wire [CCP_RSP_OPC_W-1:0] hrsp_opcode;
  input wire [CCP_TXN_W-1:0] hrsp_txnid;
  input wire [CCP_HID_W-1:0] hrsp_hid;
  input wire [CCP_GRANT_W-1:0] hrsp_grant;
  input wire [CCP_ACK_W-1:0] hrsp_ack_cnt;
  input wire hrsp_par;
  // RSP, client to home
  input wire crsp_valid;
  input wire crsp_ready;
  input wire [CCP_RSP_OPC_W-1:0] crsp_opcode;
  input wire [CCP_HID_W-1:0] crsp_hid;
  input wire crsp_par;
  // DAT, home to client
  input wire hdat_valid;
  input wire hdat_ready;
  input wire [CCP_DAT_OPC_W-1:0] hdat_opcode;
  input wire [CCP_TXN_W-1:0] hdat_txnid;
  input wire [CCP_HID_W-1:0] hdat_hid;
  input wire [CCP_GRANT_W-1:0] hdat_grant;
  input wire [CCP_ACK_W-1:0] hdat_ack_cnt;
  input wire [EHN_BEAT_IDX_W-1:0] hdat_beat;
  input wire [EHN_BEAT_W-1:0] hdat_data;
  input wire hdat_poison;
  input wire hdat_err;
  input wire [EHN_DAT_PAR_W-1:0] hdat_dpar;
  input wire hdat_cpar;
  // DAT, client to home
  input wire cdat_valid;
  input wire cdat_ready;
  input wire [CCP_DAT_OPC_W-1:0] cdat_opcode;
  input wire [CCP_HID_W-1:0] cdat_id;
  input wire [EHN_BEAT_IDX_W-1:0] cdat_beat;
  input wire [EHN_BEAT_W-1:0] cdat_data;
  input wire [EHN_BEAT_BE_W-1:0] cdat_be;
  input wire cdat_poison;
  input wire [EHN_DAT_PAR_W-1:0] cdat_dpar;
  input wire cdat_cpar;

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset. The
  // link checkers below keep flags of their own.
  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  ehn_ccp_link_chk #(
    .CTRL_W  (REQ_CTRL_W),
    .OPC_W   (CCP_REQ_OPC_W),
    .HOME_OUT(0)
  ) u_req (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (req_valid),
    .ready (req_ready),
    .ctrl  ({req_opcode, req_txnid, req_addr, req_aop, req_asize, req_crd}),
    .par   (req_par),
    .opcode(req_opcode),
    .hid   ({CCP_HID_W{1'b0}}),
    .beat  (1'b0),
    .msg_id(1'b0),
    .data  ({EHN_BEAT_W{1'b0}}),
    .dpar  ({EHN_DAT_PAR_W{1'b0}})
  );

  ehn_ccp_link_chk #(
    .CTRL_W   (SNP_CTRL_W),
    .OPC_W    (CCP_SNP_OPC_W),
    .OPC_LEGAL(SNP_LEGAL),
    .HAS_HID  (1),
    .HID_W    (CCP_HID_W),
    .HID_LIMIT(TRK_DEPTH),
    .HOME_OUT (1)
  ) u_snp (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (snp_valid),
    .ready (snp_ready),
    .ctrl  ({snp_opcode, snp_hid, snp_addr}),
    .par   (snp_par),
    .opcode(snp_opcode),
    .hid   (snp_hid),
    .beat  (1'b0),
    .msg_id(1'b0),
    .data  ({EHN_BEAT_W{1'b0}}),
    .dpar  ({EHN_DAT_PAR_W{1'b0}})
  );

  ehn_ccp_link_chk #(
    .CTRL_W   (HRSP_CTRL_W),
    .OPC_W    (CCP_RSP_OPC_W),
    .OPC_LEGAL(HRSP_LEGAL),
    .HAS_HID  (1),
    .HID_W    (CCP_HID_W),
    .HID_LIMIT(TRK_DEPTH),
    .HOME_OUT (1)
  ) u_hrsp (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (hrsp_valid),
    .ready (hrsp_ready),
    .ctrl  ({hrsp_opcode, hrsp_txnid, hrsp_hid, hrsp_grant, hrsp_ack_cnt}),
    .par   (hrsp_par),
    .opcode(hrsp_opcode),
    .hid   (hrsp_hid),
    .beat  (1'b0),
    .msg_id(1'b0),
    .data  ({EHN_BEAT_W{1'b0}}),
    .dpar  ({EHN_DAT_PAR_W{1'b0}})
  );

  ehn_ccp_link_chk #(
    .CTRL_W  (CRSP_CTRL_W),
    .OPC_W   (CCP_RSP_OPC_W),
    .HOME_OUT(0)
  ) u_crsp (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (crsp_valid),
    .ready (crsp_ready),
    .ctrl  ({crsp_opcode, crsp_hid}),
    .par   (crsp_par),
    .opcode(crsp_opcode),
    .hid   (crsp_hid),
    .beat  (1'b0),
    .msg_id(1'b0),
    .data  ({EHN_BEAT_W{1'b0}}),
    .dpar  ({EHN_DAT_PAR_W{1'b0}})
  );

  ehn_ccp_link_chk #(
    .CTRL_W   (HDAT_CTRL_W),
    .OPC_W    (CCP_DAT_OPC_W),
    .OPC_LEGAL(HDAT_LEGAL),
    .HAS_DATA (1),
    .HAS_HID  (1),
    .HID_W    (CCP_HID_W),
    .HID_LIMIT(TRK_DEPTH),
    .MSG_ID_W (HDAT_ID_W),
    .HOME_OUT (1)
  ) u_hdat (
    .clk(clk),
    .rst_n(rst_n),
    .valid(hdat_valid),
    .ready(hdat_ready),
    .ctrl({
      hdat_opcode, hdat_txnid, hdat_hid, hdat_grant, hdat_ack_cnt, hdat_beat, hdat_poison, hdat_err
    }),
    .par(hdat_cpar),
    .opcode(hdat_opcode),
    .hid(hdat_hid),
    .beat(hdat_beat),
    .msg_id({hdat_opcode, hdat_txnid, hdat_hid}),
    .data(hdat_data),
    .dpar(hdat_dpar)
  );

  ehn_ccp_link_chk #(
    .CTRL_W  (CDAT_CTRL_W),
    .OPC_W   (CCP_DAT_OPC_W),
    .HAS_DATA(1),
    .MSG_ID_W(CDAT_ID_W),
    .HOME_OUT(0)
  ) u_cdat (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (cdat_valid),
    .ready (cdat_ready),
    .ctrl  ({cdat_opcode, cdat_id, cdat_beat, cdat_be, cdat_poison}),
    .par   (cdat_cpar),
    .opcode(cdat_opcode),
    .hid   (cdat_id),
    .beat  (cdat_beat),
    .msg_id({cdat_opcode, cdat_id}),
    .data  (cdat_data),
    .dpar  (cdat_dpar)
  );

  // -------------------------------------------------------------------------
  // Field checks on the home's links
  // -------------------------------------------------------------------------
  ccp_snp_line_aligned :
  assert property (@(posedge clk)
      chk_off || !snp_valid || snp_addr[EHN_LINE_OFF_W-1:0] == {EHN_LINE_OFF_W{1'b0}})
  else $error("%m: SNP address 0x%0h is not line aligned", snp_addr);

  // RETRY and CREDIT carry their credit class (Get or Put, one bit) in the grant field
  // (doc/coherent_port.rst, RSP home to client); the other responses but GRANT carry none.
  ccp_hrsp_fields_zero :
  assert property (@(posedge clk)
      chk_off || !hrsp_valid || hrsp_opcode == RSPH_GRANT
      || (hrsp_ack_cnt == {CCP_ACK_W{1'b0}}
          && hrsp_grant[CCP_GRANT_W-1:1] == {(CCP_GRANT_W - 1) {1'b0}}
          && (!hrsp_grant[0] || hrsp_opcode == RSPH_RETRY || hrsp_opcode == RSPH_CREDIT)))
  else $error("%m: RSP opcode %0d carries a grant or ack count", hrsp_opcode);

  // hid is the home ID only in GRANT (returned in COMP_ACK); PUT_ACK, COMP, a relayed
  // INV_ACK, RETRY, CREDIT and RSPH_ERR carry 0 (doc/coherent_port.rst, RSP home to client).
  ccp_hrsp_hid_zero :
  assert property (@(posedge clk)
      chk_off || !hrsp_valid || hrsp_opcode == RSPH_GRANT || hrsp_hid == {CCP_HID_W{1'b0}})
  else $error("%m: RSP opcode %0d carries hid %0d, expected 0", hrsp_opcode, hrsp_hid);

  ccp_hdat_grant_legal :
  assert property (@(posedge clk) chk_off || !hdat_valid || hdat_grant <= GRANT_NONE)
  else $error("%m: DATA grant %0d is not defined", hdat_grant);

  ccp_ack_cnt_range :
  assert property (@(posedge clk)
      chk_off || !((hdat_valid && hdat_ack_cnt >= ACK_LIM)
                  || (hrsp_valid && hrsp_ack_cnt >= ACK_LIM)))
  else $error("%m: ack count not below N_CCP");

endmodule
