// ehn_ingress: coherent request intake, admission, retry and credit (doc/units/ingress.rst).
// Per coherent port a checked four-entry request queue (ehn_ing_req_q), a DAT intake with
// CCP_WD_SLOTS write-data slots (ehn_ing_wdata) and a queue-head stage (ehn_ing_head) that
// pairs a request with its data by txnid and retires with RETRY or ERR a head that may not be
// admitted. ehn_ing_crd counts the tracker entries each port holds and grants credits. A
// weighted round-robin arbiter over the eligible heads and the I/O bridge request admits one
// request per cycle into a registered output; a request with data leaves with req_wslot_o.
// RETRY, CREDIT and ERR leave per port on irsp_* to the RSP output. Two slot read ports: the
// memory interface's (wd_rd_*) and the atomic unit's operand capture (op_wd_*). Recovery:
// a time base of cfg_tmo_ing_i cycles bounds every wait for a partner and every unused
// credit (ing_flt_tmo_o); isolation (iso_i) and a soft reset (port_srst_i) clear a port.
// inj_ccp_par_i makes the port's next request a parity error (inj_done_o one cycle later).
// Latency: REQ handshake in cycle 0, queue head and arbitration in cycle 1, req_valid_o in
// cycle 2 (a request with data: cycle 3). One request per cycle while req_ready_i is high.
// Handshakes: REQ, DAT, snoop data, the I/O bridge request, the admitted request and irsp are
// valid/ready (req_valid_o and its payload are held while req_ready_i is low); the slot read
// ports are combinational; releases, free events, faults and status outputs are registered.

module ehn_ingress (
  clk,
  rst_n,
  ccp_req_valid_i,
  ccp_req_ready_o,
  ccp_req_opcode_i,
  ccp_req_txnid_i,
  ccp_req_addr_i,
  ccp_req_aop_i,
  ccp_req_asize_i,
  ccp_req_crd_i,
  ccp_req_par_i,
  ccp_cdat_valid_i,
  ccp_cdat_ready_o,
  ccp_cdat_opcode_i,
  ccp_cdat_id_i,
  ccp_cdat_beat_i,
  ccp_cdat_data_i,
  ccp_cdat_be_i,
  ccp_cdat_poison_i,
  ccp_cdat_dpar_i,
  ccp_cdat_cpar_i,
  snp_dat_valid_o,
  snp_dat_ready_i,
  snp_dat_opcode_o,
  snp_dat_hid_o,
  snp_dat_beat_o,
  snp_dat_data_o,
  snp_dat_poison_o,
  iob_req_valid_i,
  iob_req_ready_o,
  iob_req_src_i,
  iob_req_opcode_i,
  iob_req_txnid_i,
  iob_req_addr_i,
  req_valid_o,
  req_ready_i,
  req_src_o,
  req_class_o,
  req_opcode_o,
  req_txnid_o,
  req_addr_o,
  req_aop_o,
  req_asize_o,
  req_wslot_o,
  trk_free_valid_i,
  trk_free_src_i,
  irsp_valid_o,
  irsp_ready_i,
  irsp_room2_i,
  irsp_opcode_o,
  irsp_txnid_o,
  irsp_class_o,
  wd_rd_port_i,
  wd_rd_slot_i,
  wd_rd_data_o,
  wd_rd_be_o,
  wd_rd_poison_o,
  wd_rel_mi_valid_i,
  wd_rel_mi_port_i,
  wd_rel_mi_slot_i,
  wd_rel_trk_valid_i,
  wd_rel_trk_port_i,
  wd_rel_trk_slot_i,
  op_wd_port_i,
  op_wd_slot_i,
  op_wd_data_o,
  op_wd_poison_o,
  op_rel_valid_i,
  op_rel_port_i,
  op_rel_slot_i,
  cfg_en_i,
  cfg_port_class_i,
  cfg_port_weight_i,
  flt_parity_o,
  flt_illegal_o,
  flt_req_parity_o,
  flt_req_illegal_o,
  flt_dat_parity_o,
  flt_dat_illegal_o,
  iso_i,
  inj_ccp_par_i,
  inj_done_o,
  cfg_tmo_ing_i,
  port_srst_i,
  irsp_empty_i,
  ing_flt_tmo_o,
  ing_crd_busy_o,
  ing_idle_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter REQ_ENTRIES = 128;  // tracker entries that hold requests (victim entries excluded)

  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"

  // Requesters of the arbiter: the coherent ports, then the I/O bridge.
  localparam N_REQ = N_CCP + 1;
  localparam IOB_IDX = N_CCP;
  localparam REQ_IDXW = $clog2(N_REQ);
  localparam [PORT_WEIGHT_W-1:0] IOB_WEIGHT = 1;
  // Admitted request: {src, class, opcode, txnid, addr, aop, asize, wslot}
  localparam OUT_W    = SRC_W + CLASS_W + CCP_REQ_OPC_W + CCP_TXN_W + PA_W + CCP_AOP_W +
                        CCP_ASIZE_W + CCP_WD_SLOT_W;
  localparam SRC_PAD_W = SRC_W - CCP_PORT_W;
  localparam ING_TMO_W = 16;  // HN_TMO_ING.PERIOD: the ingress time base in cycles

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Coherent ports: REQ, client to home
  input wire [N_CCP-1:0] ccp_req_valid_i;
  output wire [N_CCP-1:0] ccp_req_ready_o;
  input wire [N_CCP*CCP_REQ_OPC_W-1:0] ccp_req_opcode_i;
  input wire [N_CCP*CCP_TXN_W-1:0] ccp_req_txnid_i;
  input wire [N_CCP*PA_W-1:0] ccp_req_addr_i;
  input wire [N_CCP*CCP_AOP_W-1:0] ccp_req_aop_i;
  input wire [N_CCP*CCP_ASIZE_W-1:0] ccp_req_asize_i;
  input wire [N_CCP-1:0] ccp_req_crd_i;
  input wire [N_CCP-1:0] ccp_req_par_i;
  // Coherent ports: DAT, client to home
  input wire [N_CCP-1:0] ccp_cdat_valid_i;
  output wire [N_CCP-1:0] ccp_cdat_ready_o;
  input wire [N_CCP*CCP_DAT_OPC_W-1:0] ccp_cdat_opcode_i;
  input wire [N_CCP*CCP_HID_W-1:0] ccp_cdat_id_i;
  input wire [N_CCP*EHN_BEAT_IDX_W-1:0] ccp_cdat_beat_i;
  input wire [N_CCP*EHN_BEAT_W-1:0] ccp_cdat_data_i;
  input wire [N_CCP*EHN_BEAT_BE_W-1:0] ccp_cdat_be_i;
  input wire [N_CCP-1:0] ccp_cdat_poison_i;
  input wire [N_CCP*EHN_DAT_PAR_W-1:0] ccp_cdat_dpar_i;
  input wire [N_CCP-1:0] ccp_cdat_cpar_i;
  // Snoop data per port, to snoop collection
  output wire [N_CCP-1:0] snp_dat_valid_o;
  input wire [N_CCP-1:0] snp_dat_ready_i;
  output wire [N_CCP*CCP_DAT_OPC_W-1:0] snp_dat_opcode_o;
  output wire [N_CCP*CCP_HID_W-1:0] snp_dat_hid_o;
  output wire [N_CCP-1:0] snp_dat_beat_o;
  output wire [N_CCP*EHN_BEAT_W-1:0] snp_dat_data_o;
  output wire [N_CCP-1:0] snp_dat_poison_o;
  // I/O bridge request (one more requester, weight 1, class RC)
  input wire iob_req_valid_i;
  output wire iob_req_ready_o;
  input wire [SRC_W-1:0] iob_req_src_i;
  input wire [CCP_REQ_OPC_W-1:0] iob_req_opcode_i;
  input wire [CCP_TXN_W-1:0] iob_req_txnid_i;
  input wire [PA_W-1:0] iob_req_addr_i;
  // Admitted request, to the tracker (registered)
  output wire req_valid_o;
  input wire req_ready_i;
  output wire [SRC_W-1:0] req_src_o;
  output wire [CLASS_W-1:0] req_class_o;
  output wire [CCP_REQ_OPC_W-1:0] req_opcode_o;
  output wire [CCP_TXN_W-1:0] req_txnid_o;
  output wire [PA_W-1:0] req_addr_o;
  output wire [CCP_AOP_W-1:0] req_aop_o;
  output wire [CCP_ASIZE_W-1:0] req_asize_o;
  output wire [CCP_WD_SLOT_W-1:0] req_wslot_o;
  // Tracker free event: one freed request entry of requester trk_free_src_i
  input wire trk_free_valid_i;
  input wire [SRC_W-1:0] trk_free_src_i;
  // Ingress responses (RETRY, CREDIT, ERR) per port, to the RSP output
  output wire [N_CCP-1:0] irsp_valid_o;
  input wire [N_CCP-1:0] irsp_ready_i;  // registered: queue not full
  input wire [N_CCP-1:0] irsp_room2_i;  // at least two entries free
  output wire [N_CCP*CCP_RSP_OPC_W-1:0] irsp_opcode_o;
  output wire [N_CCP*CCP_TXN_W-1:0] irsp_txnid_o;
  output wire [N_CCP-1:0] irsp_class_o;  // RETRY and CREDIT: 1 for the Put class
  // Write-data slot read port (memory interface), combinational
  input wire [CCP_PORT_W-1:0] wd_rd_port_i;
  input wire [CCP_WD_SLOT_W-1:0] wd_rd_slot_i;
  output reg [EHN_LINE_W-1:0] wd_rd_data_o;
  output reg [EHN_LINE_BE_W-1:0] wd_rd_be_o;
  output reg wd_rd_poison_o;
  // Slot release from the memory interface (data copied)
  input wire wd_rel_mi_valid_i;
  input wire [CCP_PORT_W-1:0] wd_rel_mi_port_i;
  input wire [CCP_WD_SLOT_W-1:0] wd_rel_mi_slot_i;
  // Slot release from the tracker (stale Put)
  input wire wd_rel_trk_valid_i;
  input wire [CCP_PORT_W-1:0] wd_rel_trk_port_i;
  input wire [CCP_WD_SLOT_W-1:0] wd_rel_trk_slot_i;
  // Second write-data slot read port (atomic unit's operand capture), combinational
  input wire [CCP_PORT_W-1:0] op_wd_port_i;
  input wire [CCP_WD_SLOT_W-1:0] op_wd_slot_i;
  output reg [EHN_LINE_W-1:0] op_wd_data_o;
  output reg op_wd_poison_o;
  // Slot release from the atomic unit (operand copied)
  input wire op_rel_valid_i;
  input wire [CCP_PORT_W-1:0] op_rel_port_i;
  input wire [CCP_WD_SLOT_W-1:0] op_rel_slot_i;
  // Configuration (registered in the register block)
  input wire cfg_en_i;
  input wire [N_CCP-1:0] cfg_port_class_i;
  input wire [N_CCP*PORT_WEIGHT_W-1:0] cfg_port_weight_i;
  // Fault events: registered one-cycle pulses, OR over ports and per port (bit n = port n)
  output wire flt_parity_o;
  output wire flt_illegal_o;
  output wire [N_CCP-1:0] flt_req_parity_o;
  output wire [N_CCP-1:0] flt_req_illegal_o;
  output wire [N_CCP-1:0] flt_dat_parity_o;
  output wire [N_CCP-1:0] flt_dat_illegal_o;
  // Safety manager: isolated ports (HN_ISO, level), parity-error injection (level per port)
  // and its application (registered pulse per port)
  input wire [N_CCP-1:0] iso_i;
  input wire [N_CCP-1:0] inj_ccp_par_i;
  output wire [N_CCP-1:0] inj_done_o;
  // Recovery: time base period (0: no ingress timeout, no credit reclaim), per-port soft
  // reset (pulse), ingress response queue empty (registered, from the RSP output)
  input wire [ING_TMO_W-1:0] cfg_tmo_ing_i;
  input wire [N_CCP-1:0] port_srst_i;
  input wire [N_CCP-1:0] irsp_empty_i;
  // Status, registered: CCP_TMO per port (pulse), credits or retried requests held per port
  // (HN_CRD_STATUS), no ingress state held at all (for HN_STATUS.IDLE)
  output wire [N_CCP-1:0] ing_flt_tmo_o;
  output wire [N_CCP-1:0] ing_crd_busy_o;
  output wire ing_idle_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_ingress: N_CCP must be 1 to 16");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_ingress: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Per-port front ends
  // -------------------------------------------------------------------------
  wire [              N_CCP-1:0] ing_head_valid_s1;
  wire [              N_CCP-1:0] ing_head_pop_s1;
  wire [N_CCP*CCP_REQ_OPC_W-1:0] ing_head_opcode_s1;
  wire [    N_CCP*CCP_TXN_W-1:0] ing_head_txnid_s1;
  wire [         N_CCP*PA_W-1:0] ing_head_addr_s1;
  wire [    N_CCP*CCP_AOP_W-1:0] ing_head_aop_s1;
  wire [  N_CCP*CCP_ASIZE_W-1:0] ing_head_asize_s1;
  wire [              N_CCP-1:0] ing_head_has_data_s1;
  wire [              N_CCP-1:0] ing_head_is_put_s1;
  wire [              N_CCP-1:0] ing_head_crd_s1;
  wire [              N_CCP-1:0] ing_head_err_s1;
  wire [              N_CCP-1:0] ing_cslot_valid_s1;
  wire [              N_CCP-1:0] ing_cslot_pop_s1;
  wire [N_CCP*CCP_WD_SLOT_W-1:0] ing_cslot_idx_s1;
  wire [    N_CCP*CCP_TXN_W-1:0] ing_cslot_id_s1;
  wire [ N_CCP*CCP_WD_SLOTS-1:0] ing_slot_drop_s1;
  wire [N_CCP*CCP_WD_SLOT_W-1:0] ing_wslot_s1;
  wire [              N_CCP-1:0] ing_elig_s1;
  wire [              N_CCP-1:0] ing_held_s1;
  wire [              N_CCP-1:0] ing_gnt_take_s1;
  wire [              N_CCP-1:0] ing_hd_irsp_valid_s1;
  wire [N_CCP*CCP_RSP_OPC_W-1:0] ing_hd_irsp_opcode_s1;
  wire [              N_CCP-1:0] ing_hd_irsp_class_s1;
  wire [              N_CCP-1:0] ing_rty_s1;
  wire [              N_CCP-1:0] ing_orphan_s1;
  wire [              N_CCP-1:0] ing_crd_use_s0;
  wire [              N_CCP-1:0] ing_crd_rel_s0;
  wire [              N_CCP-1:0] ing_crd_put_s0;
  wire [              N_CCP-1:0] crd_adm_get_ok;
  wire [              N_CCP-1:0] crd_adm_put_ok;
  wire [              N_CCP-1:0] crd_avail_get;
  wire [              N_CCP-1:0] crd_avail_put;
  wire [              N_CCP-1:0] crd_wr;
  wire                           crd_wr_put;
  wire [              N_CCP-1:0] ing_offer_s1;
  wire [   N_CCP*EHN_LINE_W-1:0] ing_port_rd_data;
  wire [N_CCP*EHN_LINE_BE_W-1:0] ing_port_rd_be;
  wire [              N_CCP-1:0] ing_port_rd_poison;
  wire [   N_CCP*EHN_LINE_W-1:0] ing_port_op_data;
  wire [              N_CCP-1:0] ing_port_op_poison;
  wire [ N_CCP*CCP_WD_SLOTS-1:0] ing_rel;
  wire [              N_CCP-1:0] ing_req_flt_par_s0;
  wire [              N_CCP-1:0] ing_req_flt_ill_s0;
  wire [              N_CCP-1:0] ing_dat_flt_par_s0;
  wire [              N_CCP-1:0] ing_dat_flt_ill_s0;
  wire [              N_CCP-1:0] ing_head_par_s1;
  wire [              N_CCP-1:0] ing_cslot_idok_s1;
  wire [    N_CCP*CCP_TXN_W-1:0] ing_hd_irsp_txnid_s1;
  wire [              N_CCP-1:0] ing_gb_s1;
  wire [              N_CCP-1:0] ing_hd_tmo_s1;
  wire [              N_CCP-1:0] ing_wd_tmo;
  wire [              N_CCP-1:0] ing_wd_open;
  wire [              N_CCP-1:0] ing_wd_idle;
  wire [              N_CCP-1:0] ing_dat_hold;  // a DAT beat waits on the port's link
  wire [              N_CCP-1:0] ing_flush;  // port cleared: isolated or in soft reset
  wire [              N_CCP-1:0] crd_tmo;
  wire [              N_CCP-1:0] crd_busy;
  wire                           crd_idle;
  wire [              N_CCP-1:0] ing_inj_par_s0;  // injection armed and not yet applied
  wire [              N_CCP-1:0] ing_inj_used_s0;
  reg  [              N_CCP-1:0] ing_inj_done_q;  // applied; held off until the level drops
  reg  [              N_CCP-1:0] ing_inj_wait_q;

  // The safety manager drops its level in the cycle after inj_done_o: the wait register keeps
  // a second request from being taken as an error in between.
  assign ing_inj_par_s0 = inj_ccp_par_i & ~ing_inj_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_inj_done_q <= {N_CCP{1'b0}};
      ing_inj_wait_q <= {N_CCP{1'b0}};
    end else begin
      ing_inj_done_q <= ing_inj_used_s0;
      ing_inj_wait_q <= (ing_inj_wait_q | ing_inj_used_s0) & inj_ccp_par_i;
    end
  end

  assign inj_done_o = ing_inj_done_q;

  // -------------------------------------------------------------------------
  // Recovery: time base, soft reset, port clear
  // -------------------------------------------------------------------------
  // The prescaler counts 1 to cfg_tmo_ing_i and ticks at the end (registered); every timed
  // wait of the unit is a 2-bit age advanced by the tick, so a wait is retired after 2 to 3
  // periods. The period register is static in use; a lower value written while counting
  // ends the period at once (>= compare).
  reg  [ING_TMO_W-1:0] ing_tb_cnt_q;
  reg  [ING_TMO_W-1:0] ing_tb_cnt_d;
  reg                  ing_tick_q;
  wire                 ing_tb_on;
  wire                 ing_tb_end;
  reg  [    N_CCP-1:0] ing_srst_q;  // soft reset in progress
  wire [    N_CCP-1:0] ing_srst_d;
  wire [    N_CCP-1:0] ing_drained;  // no head, no completed or open line, no credit state

  assign ing_tb_on  = |cfg_tmo_ing_i;
  assign ing_tb_end = ing_tb_cnt_q >= cfg_tmo_ing_i;

  always @* begin
    ing_tb_cnt_d = ing_tb_cnt_q + 1'b1;
    if (!ing_tb_on) begin
      ing_tb_cnt_d = {ING_TMO_W{1'b0}};
    end else if (ing_tb_end) begin
      ing_tb_cnt_d = {{(ING_TMO_W - 1) {1'b0}}, 1'b1};
    end
  end

  // The soft reset lasts until the port has given back its ingress state; REQ waits meanwhile.
  assign ing_drained = ~ing_head_valid_s1 & ~ing_cslot_valid_s1 & ~ing_wd_open & ~crd_busy;
  assign ing_srst_d  = port_srst_i | (ing_srst_q & ~ing_drained);
  assign ing_flush   = iso_i | ing_srst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_tb_cnt_q <= {ING_TMO_W{1'b0}};
      ing_tick_q   <= 1'b0;
      ing_srst_q   <= {N_CCP{1'b0}};
    end else begin
      ing_tb_cnt_q <= ing_tb_cnt_d;
      ing_tick_q   <= ing_tb_on & ing_tb_end;
      ing_srst_q   <= ing_srst_d;
    end
  end

  assign ing_dat_hold = ccp_cdat_valid_i & ~ccp_cdat_ready_o;

  genvar port;
  genvar slot;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      ehn_ing_req_q #(
        .PA_W(PA_W)
      ) u_req_q (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_en_i        (cfg_en_i),
        .ccp_req_valid_i (ccp_req_valid_i[port]),
        .ccp_req_ready_o (ccp_req_ready_o[port]),
        .ccp_req_opcode_i(ccp_req_opcode_i[port*CCP_REQ_OPC_W+:CCP_REQ_OPC_W]),
        .ccp_req_txnid_i (ccp_req_txnid_i[port*CCP_TXN_W+:CCP_TXN_W]),
        .ccp_req_addr_i  (ccp_req_addr_i[port*PA_W+:PA_W]),
        .ccp_req_aop_i   (ccp_req_aop_i[port*CCP_AOP_W+:CCP_AOP_W]),
        .ccp_req_asize_i (ccp_req_asize_i[port*CCP_ASIZE_W+:CCP_ASIZE_W]),
        .ccp_req_crd_i   (ccp_req_crd_i[port]),
        .ccp_req_par_i   (ccp_req_par_i[port]),
        .inj_par_i       (ing_inj_par_s0[port]),
        .inj_used_o      (ing_inj_used_s0[port]),
        .fence_i         (iso_i[port]),
        .hold_i          (ing_srst_q[port]),
        .crd_avail_get_i (crd_avail_get[port]),
        .crd_avail_put_i (crd_avail_put[port]),
        .crd_use_o       (ing_crd_use_s0[port]),
        .crd_rel_o       (ing_crd_rel_s0[port]),
        .crd_class_o     (ing_crd_put_s0[port]),
        .head_valid_o    (ing_head_valid_s1[port]),
        .head_pop_i      (ing_head_pop_s1[port]),
        .head_opcode_o   (ing_head_opcode_s1[port*CCP_REQ_OPC_W+:CCP_REQ_OPC_W]),
        .head_txnid_o    (ing_head_txnid_s1[port*CCP_TXN_W+:CCP_TXN_W]),
        .head_addr_o     (ing_head_addr_s1[port*PA_W+:PA_W]),
        .head_aop_o      (ing_head_aop_s1[port*CCP_AOP_W+:CCP_AOP_W]),
        .head_asize_o    (ing_head_asize_s1[port*CCP_ASIZE_W+:CCP_ASIZE_W]),
        .head_has_data_o (ing_head_has_data_s1[port]),
        .head_is_put_o   (ing_head_is_put_s1[port]),
        .head_crd_o      (ing_head_crd_s1[port]),
        .head_err_o      (ing_head_err_s1[port]),
        .head_par_o      (ing_head_par_s1[port]),
        .flt_parity_o    (ing_req_flt_par_s0[port]),
        .flt_illegal_o   (ing_req_flt_ill_s0[port])
      );

      ehn_ing_wdata u_wdata (
        .clk              (clk),
        .rst_n            (rst_n),
        .ccp_cdat_valid_i (ccp_cdat_valid_i[port]),
        .ccp_cdat_ready_o (ccp_cdat_ready_o[port]),
        .ccp_cdat_opcode_i(ccp_cdat_opcode_i[port*CCP_DAT_OPC_W+:CCP_DAT_OPC_W]),
        .ccp_cdat_id_i    (ccp_cdat_id_i[port*CCP_HID_W+:CCP_HID_W]),
        .ccp_cdat_beat_i  (ccp_cdat_beat_i[port*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W]),
        .ccp_cdat_data_i  (ccp_cdat_data_i[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .ccp_cdat_be_i    (ccp_cdat_be_i[port*EHN_BEAT_BE_W+:EHN_BEAT_BE_W]),
        .ccp_cdat_poison_i(ccp_cdat_poison_i[port]),
        .ccp_cdat_dpar_i  (ccp_cdat_dpar_i[port*EHN_DAT_PAR_W+:EHN_DAT_PAR_W]),
        .ccp_cdat_cpar_i  (ccp_cdat_cpar_i[port]),
        .snp_dat_valid_o  (snp_dat_valid_o[port]),
        .snp_dat_ready_i  (snp_dat_ready_i[port]),
        .snp_dat_opcode_o (snp_dat_opcode_o[port*CCP_DAT_OPC_W+:CCP_DAT_OPC_W]),
        .snp_dat_hid_o    (snp_dat_hid_o[port*CCP_HID_W+:CCP_HID_W]),
        .snp_dat_beat_o   (snp_dat_beat_o[port]),
        .snp_dat_data_o   (snp_dat_data_o[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .snp_dat_poison_o (snp_dat_poison_o[port]),
        .cslot_valid_o    (ing_cslot_valid_s1[port]),
        .cslot_pop_i      (ing_cslot_pop_s1[port]),
        .cslot_idx_o      (ing_cslot_idx_s1[port*CCP_WD_SLOT_W+:CCP_WD_SLOT_W]),
        .cslot_id_o       (ing_cslot_id_s1[port*CCP_TXN_W+:CCP_TXN_W]),
        .cslot_idok_o     (ing_cslot_idok_s1[port]),
        .rd_slot_i        (wd_rd_slot_i),
        .rd_data_o        (ing_port_rd_data[port*EHN_LINE_W+:EHN_LINE_W]),
        .rd_be_o          (ing_port_rd_be[port*EHN_LINE_BE_W+:EHN_LINE_BE_W]),
        .rd_poison_o      (ing_port_rd_poison[port]),
        .op_rd_slot_i     (op_wd_slot_i),
        .op_rd_data_o     (ing_port_op_data[port*EHN_LINE_W+:EHN_LINE_W]),
        .op_rd_poison_o   (ing_port_op_poison[port]),
        .rel_i            (ing_rel[port*CCP_WD_SLOTS+:CCP_WD_SLOTS]),
        .tick_i           (ing_tick_q),
        .flush_i          (ing_flush[port]),
        .dat_hold_i       (ing_dat_hold[port]),
        .tmo_o            (ing_wd_tmo[port]),
        .open_o           (ing_wd_open[port]),
        .idle_o           (ing_wd_idle[port]),
        .flt_parity_o     (ing_dat_flt_par_s0[port]),
        .flt_illegal_o    (ing_dat_flt_ill_s0[port])
      );

      ehn_ing_head u_head (
        .clk            (clk),
        .rst_n          (rst_n),
        .head_valid_i   (ing_head_valid_s1[port]),
        .head_txnid_i   (ing_head_txnid_s1[port*CCP_TXN_W+:CCP_TXN_W]),
        .head_has_data_i(ing_head_has_data_s1[port]),
        .head_is_put_i  (ing_head_is_put_s1[port]),
        .head_crd_i     (ing_head_crd_s1[port]),
        .head_err_i     (ing_head_err_s1[port]),
        .head_par_i     (ing_head_par_s1[port]),
        .head_pop_o     (ing_head_pop_s1[port]),
        .cslot_valid_i  (ing_cslot_valid_s1[port]),
        .cslot_idx_i    (ing_cslot_idx_s1[port*CCP_WD_SLOT_W+:CCP_WD_SLOT_W]),
        .cslot_id_i     (ing_cslot_id_s1[port*CCP_TXN_W+:CCP_TXN_W]),
        .cslot_idok_i   (ing_cslot_idok_s1[port]),
        .cslot_pop_o    (ing_cslot_pop_s1[port]),
        .slot_drop_o    (ing_slot_drop_s1[port*CCP_WD_SLOTS+:CCP_WD_SLOTS]),
        .wslot_o        (ing_wslot_s1[port*CCP_WD_SLOT_W+:CCP_WD_SLOT_W]),
        .adm_get_ok_i   (crd_adm_get_ok[port]),
        .adm_put_ok_i   (crd_adm_put_ok[port]),
        .held_i         (ing_held_s1[port]),
        .gnt_take_i     (ing_gnt_take_s1[port]),
        .elig_o         (ing_elig_s1[port]),
        .tick_i         (ing_tick_q),
        .flush_i        (ing_flush[port]),
        .dat_hold_i     (ing_dat_hold[port]),
        .req_busy_i     (ccp_req_valid_i[port]),
        .crd_wr_i       (crd_wr[port]),
        .irsp_ready_i   (irsp_ready_i[port]),
        .irsp_valid_o   (ing_hd_irsp_valid_s1[port]),
        .irsp_opcode_o  (ing_hd_irsp_opcode_s1[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W]),
        .irsp_txnid_o   (ing_hd_irsp_txnid_s1[port*CCP_TXN_W+:CCP_TXN_W]),
        .irsp_class_o   (ing_hd_irsp_class_s1[port]),
        .rty_o          (ing_rty_s1[port]),
        .gb_o           (ing_gb_s1[port]),
        .tmo_o          (ing_hd_tmo_s1[port]),
        .flt_orphan_o   (ing_orphan_s1[port])
      );

      // Slot releases, decoded per port and slot. The four sources may name different slots
      // in one cycle; they never name the same slot (a slot is released once): the port's own
      // discard names a slot still in its completed-slot queue, the others admitted slots
      // (the atomic unit an ATOMIC's, the memory interface and the tracker those of Puts).
      for (slot = 0; slot < CCP_WD_SLOTS; slot = slot + 1) begin : g_rel
        assign ing_rel[port*CCP_WD_SLOTS + slot] =
            (wd_rel_mi_valid_i && (wd_rel_mi_port_i == port) &&
             (wd_rel_mi_slot_i == slot)) ||
            (wd_rel_trk_valid_i && (wd_rel_trk_port_i == port) &&
             (wd_rel_trk_slot_i == slot)) ||
            (op_rel_valid_i && (op_rel_port_i == port) && (op_rel_slot_i == slot)) ||
            ing_slot_drop_s1[port*CCP_WD_SLOTS + slot];
      end

      // Ingress response of the port: a CREDIT (registered grant) goes first; the head does
      // not retire in that cycle. The grant was decided with two free entries, so the queue
      // has room for it whatever the head wrote in the cycle before.
      assign irsp_valid_o[port] = crd_wr[port] | ing_hd_irsp_valid_s1[port];
      assign irsp_opcode_o[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W] =
          crd_wr[port] ? RSPH_CREDIT : ing_hd_irsp_opcode_s1[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W];
      assign irsp_txnid_o[port*CCP_TXN_W+:CCP_TXN_W] =
          crd_wr[port] ? {CCP_TXN_W{1'b0}} : ing_hd_irsp_txnid_s1[port*CCP_TXN_W+:CCP_TXN_W];
      assign irsp_class_o[port] = crd_wr[port] ? crd_wr_put : ing_hd_irsp_class_s1[port];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Cycle 1: eligibility and weighted round-robin arbitration
  // -------------------------------------------------------------------------
  // A head with data is eligible only with a completed slot; the slot queue and the request
  // queue keep the client's order, so the oldest completed slot belongs to this head.
  wire [              N_REQ-1:0] arb_req_s1;
  wire [N_REQ*PORT_WEIGHT_W-1:0] arb_weight;
  wire [              N_REQ-1:0] arb_gnt_s1;
  wire [           REQ_IDXW-1:0] arb_gnt_idx_s1;
  wire                           arb_any_s1;
  wire                           arb_take_s1;
  wire                           out_in_ready;

  // HN_CTRL.EN = 0 stops new requests: the ports' queues take none and the I/O bridge
  // request (which has no queue here) is not granted; queued requests still drain.
  wire [              N_REQ-1:0] arb_elig_s1;
  reg                            arb_hold_q;
  reg  [              N_REQ-1:0] arb_hold_gnt_q;

  assign arb_elig_s1 = {iob_req_valid_i && cfg_en_i, ing_elig_s1};
  // A request offered to the output register and not taken stays offered unchanged (the
  // valid/ready rule on that register's input): while held, only the held requester competes,
  // so the grant, the payload and the arbiter's turn all stay with it. A held head cannot
  // leave its queue, so the held requester is still eligible.
  assign arb_req_s1  = arb_hold_q ? arb_hold_gnt_q : arb_elig_s1;
  // HN_PORTCFGn.WEIGHT of 0 acts as 1 inside the arbiter.
  assign arb_weight  = {IOB_WEIGHT, cfg_port_weight_i};
  assign arb_any_s1  = |arb_req_s1;
  // The output register takes a request when it is empty or its request leaves now.
  assign arb_take_s1 = arb_any_s1 && out_in_ready;

  ehn_wrr_arb #(
    .N       (N_REQ),
    .WEIGHT_W(PORT_WEIGHT_W)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (arb_req_s1),
    .weight_i (arb_weight),
    .take_i   (arb_take_s1),
    .gnt_o    (arb_gnt_s1),
    .gnt_idx_o(arb_gnt_idx_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_hold_q <= 1'b0;
    end else begin
      arb_hold_q <= arb_any_s1 && !out_in_ready;
    end
  end

  always @(posedge clk) begin
    if (arb_any_s1 && !out_in_ready) begin
      arb_hold_gnt_q <= arb_gnt_s1;
    end
  end

  wire arb_unused_idx;
  assign arb_unused_idx = ^arb_gnt_idx_s1;

  // Pops (in ehn_ing_head): the granted head leaves, with its paired slot when it carries
  // data; a retired head leaves the same way without a grant. The held offer is not retired.
  assign ing_gnt_take_s1 = {N_CCP{arb_take_s1}} & arb_gnt_s1[N_CCP-1:0];
  assign ing_held_s1 = {N_CCP{arb_hold_q}} & arb_hold_gnt_q[N_CCP-1:0];
  assign iob_req_ready_o = out_in_ready && arb_gnt_s1[IOB_IDX];

  // Admission offer: the first cycle a head without credit is offered to the output register
  // (a held offer is not counted again). It is counted as the port's entry from here on.
  assign ing_offer_s1 = {N_CCP{arb_any_s1 & ~arb_hold_q}} & arb_gnt_s1[N_CCP-1:0] &
                        ~ing_head_crd_s1;

  // -------------------------------------------------------------------------
  // Admission and credit accounting
  // -------------------------------------------------------------------------
  ehn_ing_crd #(
    .N_CCP      (N_CCP),
    .REQ_ENTRIES(REQ_ENTRIES)
  ) u_crd (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_port_weight_i(cfg_port_weight_i),
    .offer_i          (ing_offer_s1),
    .rty_i            (ing_rty_s1),
    .rty_put_i        (ing_head_is_put_s1),
    .crd_use_i        (ing_crd_use_s0),
    .crd_rel_i        (ing_crd_rel_s0),
    .crd_put_i        (ing_crd_put_s0),
    .trk_free_valid_i (trk_free_valid_i),
    .trk_free_src_i   (trk_free_src_i),
    .irsp_room2_i     (irsp_room2_i),
    .irsp_empty_i     (irsp_empty_i),
    .tick_i           (ing_tick_q),
    .clr_i            (ing_flush),
    .gb_i             (ing_gb_s1),
    .adm_get_ok_o     (crd_adm_get_ok),
    .adm_put_ok_o     (crd_adm_put_ok),
    .crd_avail_get_o  (crd_avail_get),
    .crd_avail_put_o  (crd_avail_put),
    .crd_wr_o         (crd_wr),
    .crd_wr_put_o     (crd_wr_put),
    .tmo_o            (crd_tmo),
    .busy_o           (crd_busy),
    .idle_o           (crd_idle)
  );

  // Payload select: AND-OR over the one-hot grant.
  reg     [OUT_W-1:0] arb_sel_s1;
  integer             sel_p;

  always @* begin
    arb_sel_s1 = {OUT_W{1'b0}};
    for (sel_p = 0; sel_p < N_CCP; sel_p = sel_p + 1) begin
      arb_sel_s1 = arb_sel_s1 | ({OUT_W{arb_gnt_s1[sel_p]}} &
                   {{SRC_PAD_W{1'b0}}, sel_p[CCP_PORT_W-1:0],
                    cfg_port_class_i[sel_p],
                    ing_head_opcode_s1[sel_p*CCP_REQ_OPC_W +: CCP_REQ_OPC_W],
                    ing_head_txnid_s1[sel_p*CCP_TXN_W +: CCP_TXN_W],
                    ing_head_addr_s1[sel_p*PA_W +: PA_W],
                    ing_head_aop_s1[sel_p*CCP_AOP_W +: CCP_AOP_W],
                    ing_head_asize_s1[sel_p*CCP_ASIZE_W +: CCP_ASIZE_W],
                    ing_wslot_s1[sel_p*CCP_WD_SLOT_W +: CCP_WD_SLOT_W]});
    end
    arb_sel_s1 = arb_sel_s1 | ({OUT_W{arb_gnt_s1[IOB_IDX]}} &
                 {iob_req_src_i, CLASS_RC, iob_req_opcode_i, iob_req_txnid_i, iob_req_addr_i,
                  {CCP_AOP_W{1'b0}}, {CCP_ASIZE_W{1'b0}}, {CCP_WD_SLOT_W{1'b0}}});
  end

  // -------------------------------------------------------------------------
  // Cycle 2: admitted-request register
  // -------------------------------------------------------------------------
  wire [OUT_W-1:0] out_data;

  ehn_pipe_reg #(
    .WIDTH(OUT_W)
  ) u_out_reg (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (arb_any_s1),
    .in_ready_o (out_in_ready),
    .in_data_i  (arb_sel_s1),
    .out_valid_o(req_valid_o),
    .out_ready_i(req_ready_i),
    .out_data_o (out_data)
  );

  assign {req_src_o, req_class_o, req_opcode_o, req_txnid_o, req_addr_o, req_aop_o,
          req_asize_o, req_wslot_o} = out_data;

  // -------------------------------------------------------------------------
  // Write-data slot read ports: port select as an AND-OR over a decoded port index (each
  // port already selected its slot). A port index >= N_CCP reads zeros.
  // -------------------------------------------------------------------------
  wire    [N_CCP-1:0] ing_rd_port_sel;
  wire    [N_CCP-1:0] ing_op_port_sel;
  integer             rd_p;
  integer             op_p;

  genvar sel_port;
  generate
    for (sel_port = 0; sel_port < N_CCP; sel_port = sel_port + 1) begin : g_rd_sel
      assign ing_rd_port_sel[sel_port] = wd_rd_port_i == sel_port;
      assign ing_op_port_sel[sel_port] = op_wd_port_i == sel_port;
    end
  endgenerate

  always @* begin
    wd_rd_data_o   = {EHN_LINE_W{1'b0}};
    wd_rd_be_o     = {EHN_LINE_BE_W{1'b0}};
    wd_rd_poison_o = 1'b0;
    for (rd_p = 0; rd_p < N_CCP; rd_p = rd_p + 1) begin
      wd_rd_data_o   = wd_rd_data_o | ({EHN_LINE_W{ing_rd_port_sel[rd_p]}} &
                       ing_port_rd_data[rd_p*EHN_LINE_W +: EHN_LINE_W]);
      wd_rd_be_o     = wd_rd_be_o | ({EHN_LINE_BE_W{ing_rd_port_sel[rd_p]}} &
                       ing_port_rd_be[rd_p*EHN_LINE_BE_W +: EHN_LINE_BE_W]);
      wd_rd_poison_o = wd_rd_poison_o | (ing_rd_port_sel[rd_p] && ing_port_rd_poison[rd_p]);
    end
  end

  // The atomic unit's read port: the same select, no byte enables (the operand's lanes are
  // fixed by the address).
  always @* begin
    op_wd_data_o   = {EHN_LINE_W{1'b0}};
    op_wd_poison_o = 1'b0;
    for (op_p = 0; op_p < N_CCP; op_p = op_p + 1) begin
      op_wd_data_o   = op_wd_data_o | ({EHN_LINE_W{ing_op_port_sel[op_p]}} &
                       ing_port_op_data[op_p*EHN_LINE_W +: EHN_LINE_W]);
      op_wd_poison_o = op_wd_poison_o | (ing_op_port_sel[op_p] && ing_port_op_poison[op_p]);
    end
  end

  // -------------------------------------------------------------------------
  // Fault events: per port and OR over ports, registered (control state, reset)
  // -------------------------------------------------------------------------
  wire             flt_parity_d;
  wire             flt_illegal_d;
  wire [N_CCP-1:0] flt_dat_ill_d;
  reg              flt_parity_q;
  reg              flt_illegal_q;
  reg  [N_CCP-1:0] flt_req_par_q;
  reg  [N_CCP-1:0] flt_req_ill_q;
  reg  [N_CCP-1:0] flt_dat_par_q;
  reg  [N_CCP-1:0] flt_dat_ill_q;

  // Write data that matches no request is a DAT rule break of its port.
  assign flt_dat_ill_d = ing_dat_flt_ill_s0 | ing_orphan_s1;
  assign flt_parity_d  = |(ing_req_flt_par_s0 | ing_dat_flt_par_s0);
  assign flt_illegal_d = |(ing_req_flt_ill_s0 | flt_dat_ill_d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_parity_q  <= 1'b0;
      flt_illegal_q <= 1'b0;
      flt_req_par_q <= {N_CCP{1'b0}};
      flt_req_ill_q <= {N_CCP{1'b0}};
      flt_dat_par_q <= {N_CCP{1'b0}};
      flt_dat_ill_q <= {N_CCP{1'b0}};
    end else begin
      flt_parity_q  <= flt_parity_d;
      flt_illegal_q <= flt_illegal_d;
      flt_req_par_q <= ing_req_flt_par_s0;
      flt_req_ill_q <= ing_req_flt_ill_s0;
      flt_dat_par_q <= ing_dat_flt_par_s0;
      flt_dat_ill_q <= flt_dat_ill_d;
    end
  end

  assign flt_parity_o      = flt_parity_q;
  assign flt_illegal_o     = flt_illegal_q;
  assign flt_req_parity_o  = flt_req_par_q;
  assign flt_req_illegal_o = flt_req_ill_q;
  assign flt_dat_parity_o  = flt_dat_par_q;
  assign flt_dat_illegal_o = flt_dat_ill_q;

  // -------------------------------------------------------------------------
  // Recovery status: CCP_TMO per port, credit state, idle (registered)
  // -------------------------------------------------------------------------
  // The credit reclaim event is registered in ehn_ing_crd already; it arrives one cycle
  // later than the pairing timeouts.
  reg [N_CCP-1:0] ing_tmo_q;
  reg             ing_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_tmo_q  <= {N_CCP{1'b0}};
      ing_idle_q <= 1'b1;
    end else begin
      ing_tmo_q <= ing_hd_tmo_s1 | ing_wd_tmo | crd_tmo;
      ing_idle_q <= crd_idle & ~|ing_head_valid_s1 & ~|ing_cslot_valid_s1 & (&ing_wd_idle) &
                    ~|ing_srst_q & ~req_valid_o;
    end
  end

  assign ing_flt_tmo_o  = ing_tmo_q;
  assign ing_crd_busy_o = crd_busy;
  assign ing_idle_o     = ing_idle_q;

endmodule
