// ehn_ccp_port_chk: protocol checker for one coherent port, its six links
// (doc/coherent_port.rst): REQ and the client's RSP and DAT (handshake and beat order), SNP
// and the home's RSP and DAT (also parity, legal opcodes, hid below TRK_DEPTH). Field checks
// the link checker cannot state: SNP addresses are line aligned; a home RSP other than GRANT
// carries grant, ack count and hid 0; DATA grants are GRANT_S .. GRANT_NONE; an ack count
// counts Invs to clients other than the requester, so it is below N_CCP. Ordering after ERR
// (Error response; ordering rule 10): no INV_ACK transfer carries a txnid closed by an ERR and
// not reopened by a REQ of that txnid, and no request gets more INV_ACKs than its ack count.
// Limits (see the section below): a txnid is judged only from the link, so an INV_ACK of a
// closed request taken after the txnid's next REQ counts for that request; an ERR that may
// answer a REQ taken with bad parity, and every ERR of a txnid reused while its previous
// request could still be relayed to (a client reset while the home runs), closes nothing.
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

  // -------------------------------------------------------------------------
  // INV_ACK after the ERR that closed its request (Error response; ordering rule 10)
  // -------------------------------------------------------------------------
  // Per txnid, from the transfers on this port's links alone:
  // - closed: an ERR closed the request; a REQ with the txnid taken with good parity (a new
  //   request or the credited resend of a retried one) reopens it. An INV_ACK while closed
  //   fails ccp_inv_ack_after_err. RETRY closes nothing (the retried request stays
  //   outstanding and its resend is the same request); CREDIT names no request.
  // - badpar: a REQ taken with bad parity names the txnid. Its txnid is the one received,
  //   which may be corrupt, so the next ERR of the txnid may answer it rather than the
  //   client's request with that txnid: that ERR clears badpar and closes nothing, and such
  //   a REQ neither opens nor reopens the txnid (the home admits no request from it, so it is
  //   relayed no INV_ACK). A later ERR of the txnid closes as any.
  // - open, ack count, INV_ACKs counted: from a good REQ until the request can be relayed
  //   nothing more (ERR, PUT_ACK, COMP, or DATA or GRANT with all its ack count relayed). A
  //   request relayed more INV_ACKs than the ack count of its DATA or GRANT fails
  //   ccp_inv_ack_count.
  // - stale: the txnid was reused (a good REQ without crd) while its previous request was
  //   open or a bad-parity REQ of the txnid was unanswered. The client keeps txnids unique,
  //   so this is a client reset while the home runs (the reset client reuses txnids without
  //   the home having closed the old requests; relays of an old request answered DATA before
  //   an isolation may still come), or a client fault. While stale, no ERR closes the txnid
  //   and the count is not checked; the next reuse that finds the txnid clean clears it.
  // ERRs of a port clear (isolation, soft reset) answer requests still queued at ingress:
  // each closes its request as above. A line's ERR of the pairing bound names the line's id:
  // ordering rule 5 makes it the txnid of the line's own request, so it closes that request.
  // Where the link cannot tell which request an ERR answers, the checker closes nothing.
  localparam TXNS = 1 << CCP_TXN_W;
  localparam [CCP_ACK_W-1:0] INV_CNT_MAX = {CCP_ACK_W{1'b1}};

  wire chk_req_xfer = req_valid && req_ready;
  wire chk_req_par_ok = ^{req_opcode, req_txnid, req_addr, req_aop, req_asize, req_crd, req_par}
                        == 1'b0;
  wire chk_rsp_xfer = hrsp_valid && hrsp_ready;
  wire chk_inv_xfer = chk_rsp_xfer && hrsp_opcode == RSPH_INV_ACK;
  wire chk_err_xfer = chk_rsp_xfer && hrsp_opcode == RSPH_ERR;
  wire chk_done_xfer = chk_rsp_xfer && (hrsp_opcode == RSPH_PUT_ACK || hrsp_opcode == RSPH_COMP);
  wire chk_grant_xfer = chk_rsp_xfer && hrsp_opcode == RSPH_GRANT;
  wire chk_data_xfer = hdat_valid && hdat_ready && hdat_beat == {EHN_BEAT_IDX_W{1'b0}};

  reg [TXNS-1:0] chk_closed_q;
  reg [TXNS-1:0] chk_badpar_q;
  reg [TXNS-1:0] chk_open_q;
  reg [TXNS-1:0] chk_stale_q;
  reg [TXNS-1:0] chk_ack_known_q;
  reg [CCP_ACK_W-1:0] chk_ack_q[0:TXNS-1];
  reg [CCP_ACK_W-1:0] chk_inv_q[0:TXNS-1];
  integer chk_t;

  // A cycle has at most three transfers that name a txnid (hrsp, hdat beat 0, REQ), so only
  // their entries change: chk_update loads one entry, applies the transfers that name it in
  // the order the home's answers first, then the client's REQ (a client reuses a txnid only
  // after the answer that freed it has transferred), and writes it back. The other entries
  // are not evaluated, so the checker's cost does not grow with the txnid space.
  task automatic chk_update(input [CCP_TXN_W-1:0] t, input bit on_rsp, input bit on_dat,
                            input bit on_req);
    bit                 c;
    bit                 b;
    bit                 o;
    bit                 st;
    bit                 k;
    bit [CCP_ACK_W-1:0] a;
    bit [CCP_ACK_W-1:0] n;
    bit [CCP_ACK_W-1:0] ack;
    bit                 answer;
    c      = chk_closed_q[t];
    b      = chk_badpar_q[t];
    o      = chk_open_q[t];
    st     = chk_stale_q[t];
    k      = chk_ack_known_q[t];
    a      = chk_ack_q[t];
    n      = chk_inv_q[t];
    answer = 1'b0;
    ack    = hrsp_ack_cnt;
    if (on_rsp && chk_inv_xfer) begin
      if (n != INV_CNT_MAX) begin
        n = n + 1'b1;
      end
      if (k && n >= a) begin
        o = 1'b0;
      end
    end
    if (on_rsp && chk_err_xfer) begin
      if (chk_badpar_q[t]) begin
        b = 1'b0;
      end else begin
        o = 1'b0;
        k = 1'b0;
        c = !st;
      end
    end
    if (on_rsp && chk_done_xfer) begin
      o = 1'b0;
    end
    if (on_rsp && chk_grant_xfer) begin
      answer = 1'b1;
    end
    if (on_dat) begin
      answer = 1'b1;
      ack    = hdat_ack_cnt;
    end
    if (answer) begin
      k = 1'b1;
      a = ack;
      if (n >= ack) begin
        o = 1'b0;
      end
    end
    if (on_req) begin
      if (!chk_req_par_ok) begin
        b = 1'b1;
      end else if (req_crd) begin
        c = 1'b0;
        o = 1'b1;
      end else begin
        st = o || chk_badpar_q[t];
        c  = 1'b0;
        o  = 1'b1;
        k  = 1'b0;
        n  = {CCP_ACK_W{1'b0}};
      end
    end
    chk_closed_q[t]    <= c;
    chk_badpar_q[t]    <= b;
    chk_open_q[t]      <= o;
    chk_stale_q[t]     <= st;
    chk_ack_known_q[t] <= k;
    chk_ack_q[t]       <= a;
    chk_inv_q[t]       <= n;
  endtask

  wire chk_dat_on_rsp = chk_rsp_xfer && chk_data_xfer && hdat_txnid == hrsp_txnid;
  wire chk_req_on_rsp = chk_rsp_xfer && chk_req_xfer && req_txnid == hrsp_txnid;
  wire chk_req_on_dat = chk_data_xfer && chk_req_xfer && req_txnid == hdat_txnid;

  always @(posedge clk) begin
    if (chk_off) begin
      chk_closed_q    <= {TXNS{1'b0}};
      chk_badpar_q    <= {TXNS{1'b0}};
      chk_open_q      <= {TXNS{1'b0}};
      chk_stale_q     <= {TXNS{1'b0}};
      chk_ack_known_q <= {TXNS{1'b0}};
      for (chk_t = 0; chk_t < TXNS; chk_t = chk_t + 1) begin
        chk_ack_q[chk_t] <= {CCP_ACK_W{1'b0}};
        chk_inv_q[chk_t] <= {CCP_ACK_W{1'b0}};
      end
    end else begin
      if (chk_rsp_xfer) begin
        chk_update(hrsp_txnid, 1'b1, chk_dat_on_rsp, chk_req_on_rsp);
      end
      if (chk_data_xfer && !chk_dat_on_rsp) begin
        chk_update(hdat_txnid, 1'b0, 1'b1, chk_req_on_dat);
      end
      if (chk_req_xfer && !chk_req_on_rsp && !(chk_req_on_dat && !chk_dat_on_rsp)) begin
        chk_update(req_txnid, 1'b0, 1'b0, 1'b1);
      end
    end
  end

  // INV_ACKs of hdat_txnid counted by the end of this cycle (this cycle's INV_ACK of it
  // included), for the DATA that brings the ack count after them.
  wire [CCP_ACK_W-1:0] chk_dat_inv = (chk_inv_xfer && hrsp_txnid == hdat_txnid
                                      && chk_inv_q[hdat_txnid] != INV_CNT_MAX)
                                     ? chk_inv_q[hdat_txnid] + 1'b1 : chk_inv_q[hdat_txnid];

  wire chk_inv_closed = chk_closed_q[hrsp_txnid];
  // More INV_ACKs than the ack count: at an INV_ACK once the count is known, or at the DATA or
  // GRANT that brings the count after INV_ACKs that came first.
  wire chk_inv_over = !chk_stale_q[hrsp_txnid] && chk_ack_known_q[hrsp_txnid]
                      && chk_inv_q[hrsp_txnid] >= chk_ack_q[hrsp_txnid];
  wire chk_data_over = chk_data_xfer && !chk_stale_q[hdat_txnid] && chk_dat_inv > hdat_ack_cnt;
  wire chk_grant_over = chk_grant_xfer && !chk_stale_q[hrsp_txnid]
                        && chk_inv_q[hrsp_txnid] > hrsp_ack_cnt;

  ccp_inv_ack_after_err :
  assert property (@(posedge clk) chk_off || !(chk_inv_xfer && chk_inv_closed))
  else
    $error(
        "%m: INV_ACK txnid %0d after the RSPH_ERR that closed its request (no REQ since)",
        hrsp_txnid
    );

  ccp_inv_ack_count :
  assert property (@(posedge clk)
      chk_off || !((chk_inv_xfer && chk_inv_over) || chk_data_over || chk_grant_over))
  else $error("%m: more INV_ACKs relayed for a request than its ack count");

endmodule
