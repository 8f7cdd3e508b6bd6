// ehn_trk: transaction tracker, the home node's point of serialization.
// TRK_DEPTH entries, each holding one admitted request and its progress. T1: the request takes
// the registered free entry, its line is compared with every valid entry (CAM) and its snoop-
// filter lookup is launched speculatively. T2: with a same-line hazard the entry is parked at
// the tail of the line's wait chain and lk_kill_o cancels the lookup; without one it is the
// chain head and a memory-reading request's speculative read goes to mr_* (mr_valid_o in the
// cycle after T2). Entries complete out of order (action done, reads and writes done,
// COMP_ACK received, snoop answers collected, response sent) and free; a freed head wakes its
// successor; woken lookups and new requests take the lookup slot in turn. An action with a
// forward or invalidations holds the entry (and its write and PUT_ACK / COMP, not GRANT)
// until its snp_done_i pulse. Woken lookups, reads, writes and responses are selected one each
// per cycle, oldest age class first (ehn_trk_age), round robin within a class. Submodules:
// ehn_trk_alloc, _evt, _entry, _age, _old, _sel, _out, _frep (page: doc/units/tracker.rst).
// Victim entries (the top TRK_VIC_RES) take only EVICT requests (ev_*), ahead of the ingress's;
// a full-set miss waits for act_wait's event. Safety: timeout events, error completion of MEM
// and SNP timeouts (none after a committed line, dtx_cmt_i; RmvI / RmvS repair lookups),
// isolation (sm_iso_i; none after DATA sent, dtx_sent_i). ATOMIC: op_* at admission, done awaited.
// Handshakes: valid/ready on in, lk, mr, mw, rsp (valid never depends on ready; lk_valid_o
// does not depend on lk_ready_i, in_ready_o does); act, done, comp, cack, snp_done, tmo, op,
// wd_rel are pulses.

module ehn_trk (
  clk,
  rst_n,
  in_valid_i,
  in_ready_o,
  in_src_i,
  in_class_i,
  in_opcode_i,
  in_txnid_i,
  in_addr_i,
  in_aop_i,
  in_asize_i,
  in_wslot_i,
  lk_valid_o,
  lk_ready_i,
  lk_line_o,
  lk_trk_o,
  lk_src_o,
  lk_class_o,
  lk_opcode_o,
  lk_txnid_o,
  lk_spec_rd_o,
  lk_kill_o,
  act_valid_i,
  act_trk_i,
  act_data_src_i,
  act_mem_rd_i,
  act_mem_wr_i,
  act_wr_poison_i,
  act_wd_drop_i,
  act_rsp_i,
  act_grant_i,
  act_ack_cnt_i,
  act_expect_comp_i,
  act_err_i,
  act_fwd_i,
  act_fwd_port_i,
  act_holder_i,
  act_inv_mask_i,
  snp_done_i,
  dtx_cmt_i,
  dtx_sent_i,
  act_sf_full_i,
  act_wait_i,
  act_evict_i,
  act_set_free_i,
  act_again_i,
  act_set_i,
  ev_valid_i,
  ev_line_i,
  vic_claim_i,
  vic_room1_o,
  vic_room2_o,
  mr_valid_o,
  mr_ready_i,
  mr_trk_o,
  mr_line_o,
  mw_valid_o,
  mw_ready_i,
  mw_trk_o,
  mw_line_o,
  mw_port_o,
  mw_slot_o,
  mw_poison_o,
  mw_done_valid_i,
  mw_done_trk_i,
  mw_blk_i,
  rd_done_valid_i,
  rd_done_trk_i,
  comp_valid_i,
  comp_trk_i,
  wd_rel_valid_o,
  wd_rel_port_o,
  wd_rel_slot_o,
  rsp_valid_o,
  rsp_ready_i,
  rsp_port_o,
  rsp_opcode_o,
  rsp_txnid_o,
  rsp_hid_o,
  rsp_grant_o,
  rsp_ack_cnt_o,
  free_valid_o,
  free_src_o,
  flt_comp_o,
  rsp_crd_ret_i,
  rly_crd_ret_i,
  rly_crd_ok_i,
  rsp_stop_o,
  rly_kill_o,
  rsp_io_o,
  mw_io_o,
  mw_txnid_o,
  iob_cack_valid_i,
  iob_cack_trk_i,
  dtx_rd_ok_i,
  op_valid_o,
  op_trk_o,
  op_port_o,
  op_txnid_o,
  op_addr_o,
  op_aop_o,
  op_asize_o,
  op_slot_o,
  at_done_valid_i,
  at_done_trk_i,
  sm_tmo_err_valid_i,
  sm_tmo_err_kind_i,
  sm_tmo_err_trk_i,
  sm_iso_i,
  tmo_req_start_o,
  tmo_req_stop_o,
  tmo_mem_start_o,
  tmo_mem_stop_o,
  flt_late_mem_o,
  trk_ent_src_o,
  trk_ent_line_o,
  idle_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8 (COMP_ACK inputs of the I/O bridge)
  parameter N_MEM = 2;  // memory ports, 1, 2 or 4
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter SF_SETS = 2048;  // snoop-filter sets, power of 2 (way-free events name a set)

  `include "ehn_defs.vh"
  `include "ehn_sm_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  // Victim entries (the top TRK_VIC_RES indices) are kept for back-invalidation victims; the
  // ingress admits at most TRK_REQ_ENTRIES requests.
  `include "ehn_trk_res.vh"
  localparam [TRK_DEPTH-1:0] TRK_REQ_MASK = {TRK_DEPTH{1'b1}} >> TRK_VIC_RES;
  localparam [TRK_DEPTH-1:0] TRK_VIC_MASK = ~TRK_REQ_MASK;
  localparam VIC_CNT_W = $clog2(TRK_VIC_RES + 1);
  localparam SET_W = $clog2(SF_SETS);
  // Age classes (ehn_trk_age): thermometer bits per entry, TRK_AGE_CLS_W + 1 classes, one
  // class per TRK_DEPTH / (TRK_AGE_CLS_W + 1) allocations
  localparam TRK_AGE_CLS_W = 3;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  // Admitted request from the ingress
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [SRC_W-1:0] in_src_i;
  input wire [CLASS_W-1:0] in_class_i;
  input wire [CCP_REQ_OPC_W-1:0] in_opcode_i;
  input wire [CCP_TXN_W-1:0] in_txnid_i;
  // Byte address; bits [5:0] are ignored (line requests) but for an ATOMIC's op_addr_o
  input wire [PA_W-1:0] in_addr_i;
  input wire [CCP_AOP_W-1:0] in_aop_i;
  input wire [CCP_ASIZE_W-1:0] in_asize_i;
  input wire [CCP_WD_SLOT_W-1:0] in_wslot_i;
  // Lookup to the snoop filter
  output wire lk_valid_o;
  input wire lk_ready_i;
  output wire [LINE_W-1:0] lk_line_o;
  output wire [TRK_W-1:0] lk_trk_o;
  output wire [SRC_W-1:0] lk_src_o;
  output wire [CLASS_W-1:0] lk_class_o;
  output wire [CCP_REQ_OPC_W-1:0] lk_opcode_o;
  output wire [CCP_TXN_W-1:0] lk_txnid_o;
  output wire lk_spec_rd_o;
  output wire lk_kill_o;
  // Protocol engine action
  input wire act_valid_i;
  input wire [TRK_W-1:0] act_trk_i;
  // Data source: memory data is answered RSPH_ERR after a memory timeout
  input wire [DSRC_W-1:0] act_data_src_i;
  input wire act_mem_rd_i;
  input wire act_mem_wr_i;
  input wire act_wr_poison_i;  // with act_mem_wr_i: write the data poisoned
  input wire act_wd_drop_i;
  input wire [RSPK_W-1:0] act_rsp_i;
  input wire [CCP_GRANT_W-1:0] act_grant_i;
  input wire [CCP_ACK_W-1:0] act_ack_cnt_i;
  input wire act_expect_comp_i;
  input wire act_err_i;
  input wire [SNPK_W-1:0] act_fwd_i;  // forward sent: wait for snp_done_i
  input wire [CCP_PORT_W-1:0] act_fwd_port_i;  // ... to this port (the owner or forwarder)
  input wire act_holder_i;  // the requester was a holder of the line (relation H)
  input wire [N_CCP-1:0] act_inv_mask_i;  // invalidations sent: wait for snp_done_i
  input wire act_sf_full_i;  // miss in a full set: look up again later
  input wire [WAIT_W-1:0] act_wait_i;  // ... after this event (WAIT_NOW, WAIT_SET, WAIT_VIC)
  input wire act_evict_i;  // ... and a victim was marked busy: a victim entry is claimed
  input wire act_set_free_i;  // the action's update emptied a way of the set act_set_i
  input wire act_again_i;  // recall step: the entry looks up again when done (EVICT only)
  input wire [SET_W-1:0] act_set_i;  // set of the action's line
  // Evicted line from the snoop filter (event): an EVICT request for a victim entry
  input wire ev_valid_i;
  input wire [LINE_W-1:0] ev_line_i;
  // The snoop filter's isolation sweep marked a victim (pulse): a victim entry is claimed; it
  // claims only with vic_room2_o, in a cycle in which no action claims (its result slot was
  // the sweep's own)
  input wire vic_claim_i;
  // Victim entries neither in use nor claimed (registered): at least one / at least two
  output reg vic_room1_o;
  output reg vic_room2_o;
  // Snoop answers of an entry collected and relayed (snoop unit), one pulse per entry
  input wire [TRK_DEPTH-1:0] snp_done_i;
  // A line of the entry committed (direct transfer, registered: a memory line taken by its
  // destination, a forwarded line decided; no timeout drops it any more), any number
  input wire [TRK_DEPTH-1:0] dtx_cmt_i;
  // A DATA of the entry is on its requester's DAT link (direct transfer, registered: beat 0
  // offered; the line completes there, isolated or not), any number
  input wire [TRK_DEPTH-1:0] dtx_sent_i;
  // Memory read request
  output wire mr_valid_o;
  input wire mr_ready_i;
  output wire [TRK_W-1:0] mr_trk_o;
  output wire [LINE_W-1:0] mr_line_o;
  // Memory write request and its completion
  output wire mw_valid_o;
  input wire mw_ready_i;
  output wire [TRK_W-1:0] mw_trk_o;
  output wire [LINE_W-1:0] mw_line_o;
  output wire [CCP_PORT_W-1:0] mw_port_o;
  output wire [CCP_WD_SLOT_W-1:0] mw_slot_o;
  output wire mw_poison_o;
  input wire mw_done_valid_i;
  input wire [TRK_W-1:0] mw_done_trk_i;
  input wire [TRK_DEPTH-1:0] mw_blk_i;  // entries whose write may not be selected now
  // Read done from direct transfer, one per memory port
  input wire [N_MEM-1:0] rd_done_valid_i;
  input wire [N_MEM*TRK_W-1:0] rd_done_trk_i;
  // COMP_ACK from the completion intake, one per coherent port
  input wire [N_CCP-1:0] comp_valid_i;
  input wire [N_CCP*TRK_W-1:0] comp_trk_i;
  // Stale-Put write-data release to the ingress
  output wire wd_rel_valid_o;
  output wire [CCP_PORT_W-1:0] wd_rel_port_o;
  output wire [CCP_WD_SLOT_W-1:0] wd_rel_slot_o;
  // Response to the response output
  output wire rsp_valid_o;
  input wire rsp_ready_i;
  output wire [CCP_PORT_W-1:0] rsp_port_o;
  output wire [CCP_RSP_OPC_W-1:0] rsp_opcode_o;
  output wire [CCP_TXN_W-1:0] rsp_txnid_o;
  output wire [CCP_HID_W-1:0] rsp_hid_o;
  output wire [CCP_GRANT_W-1:0] rsp_grant_o;
  output wire [CCP_ACK_W-1:0] rsp_ack_cnt_o;
  // Free event for the ingress's credit accounting: one pulse per freed request entry
  output wire free_valid_o;
  output wire [SRC_W-1:0] free_src_o;
  // COMP_ACK from a port that is not the entry's requester (registered pulse per port)
  output wire [N_CCP-1:0] flt_comp_o;
  // Response credits returned by the response output, one per response that left port n
  input wire [N_CCP-1:0] rsp_crd_ret_i;
  // Relay credits of the snoop unit (returned; two or more, registered), and to its relays:
  // per port, stopped taking RSP; per entry, the requester was answered RSPH_ERR (registered)
  input wire [N_CCP-1:0] rly_crd_ret_i;
  input wire [N_CCP-1:0] rly_crd_ok_i;
  output wire [N_CCP-1:0] rsp_stop_o;
  output wire [TRK_DEPTH-1:0] rly_kill_o;
  // rsp_* and mw_* requester is an I/O port (rsp_port_o, mw_port_o are its index)
  output wire rsp_io_o;
  output wire mw_io_o;
  output wire [CCP_TXN_W-1:0] mw_txnid_o;
  // COMP_ACK of the I/O bridge, one per I/O port (a GetV line received whole)
  input wire [N_IOP-1:0] iob_cack_valid_i;
  input wire [N_IOP*TRK_W-1:0] iob_cack_trk_i;
  // Direct transfer has a line slot for one more memory line of coherent port p (registered)
  input wire [N_CCP-1:0] dtx_rd_ok_i;
  // Admitted ATOMIC to the atomic unit (registered pulse, one per ATOMIC)
  output reg op_valid_o;
  output reg [TRK_W-1:0] op_trk_o;
  output reg [CCP_PORT_W-1:0] op_port_o;
  output reg [CCP_TXN_W-1:0] op_txnid_o;
  output reg [PA_W-1:0] op_addr_o;
  output reg [CCP_AOP_W-1:0] op_aop_o;
  output reg [CCP_ASIZE_W-1:0] op_asize_o;
  output reg [CCP_WD_SLOT_W-1:0] op_slot_o;
  // Atomic unit: an ATOMIC entry waits for its done
  input wire at_done_valid_i;
  input wire [TRK_W-1:0] at_done_trk_i;
  // Safety manager: timeout error (kinds MEM and SNP act here) and isolated coherent ports
  input wire sm_tmo_err_valid_i;
  input wire [TMO_KIND_W-1:0] sm_tmo_err_kind_i;
  input wire [TRK_W-1:0] sm_tmo_err_trk_i;
  input wire [N_CCP-1:0] sm_iso_i;
  // Timeout events and entry records to the safety manager (registered)
  output wire [TRK_DEPTH-1:0] tmo_req_start_o;  // entry allocated
  output wire [TRK_DEPTH-1:0] tmo_req_stop_o;  // entry freed
  output wire [TRK_DEPTH-1:0] tmo_mem_start_o;  // AR (mr_*) or AW (mw_*) handshake
  output wire [TRK_DEPTH-1:0] tmo_mem_stop_o;  // write done, none left outstanding
  output wire [TRK_DEPTH-1:0] flt_late_mem_o;  // read or write done after a memory timeout
  output wire [TRK_DEPTH*SRC_W-1:0] trk_ent_src_o;  // requester of every entry
  output wire [TRK_DEPTH*LINE_W-1:0] trk_ent_line_o;  // line of every entry
  // Status
  output wire idle_o;

  // -------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------
  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_depth
      $error("ehn_trk: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_ccp
      $error("ehn_trk: N_CCP must be 1 to 16");
    end
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_iop
      $error("ehn_trk: N_IOP must be 1 to 8");
    end
    if (N_MEM != 1 && N_MEM != 2 && N_MEM != 4) begin : g_bad_mem
      $error("ehn_trk: N_MEM must be 1, 2 or 4");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa
      $error("ehn_trk: PA_W must be 32 to 52");
    end
    if (TRK_REQ_ENTRIES < TRK_VIC_RES) begin : g_bad_res
      $error("ehn_trk: the victim reserve must leave at least as many request entries");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Request decode (T1)
  // -------------------------------------------------------------------------
  wire [LINE_W-1:0] in_line;
  wire              in_rd;  // the request reads memory: speculative read on its first lookup

  assign in_line = in_addr_i[PA_W-1:EHN_LINE_OFF_W];
  assign in_rd   = (in_opcode_i == REQ_GETS) | (in_opcode_i == REQ_GETM) |
                   (in_opcode_i == REQ_GETV) | (in_opcode_i == REQ_ATOMIC);

  // -------------------------------------------------------------------------
  // Victim entries: claims and EVICT requests
  // -------------------------------------------------------------------------
  // vic_cnt counts victim entries in use or claimed by an evicting action; the engine evicts
  // only with room, so the FIFO of evicted lines never overflows and an EVICT request always
  // finds a free victim entry.
  wire    [            TRK_DEPTH-1:0] ent_free_w;
  reg     [            VIC_CNT_W-1:0] vic_cnt_q;
  reg     [            VIC_CNT_W-1:0] vic_frees;
  wire    [            VIC_CNT_W-1:0] vic_cnt_d;
  wire    [            VIC_CNT_W-1:0] vic_left_d;
  wire                                inj_valid;
  wire                                inj_sel;
  wire                                inj_fire;
  wire    [               LINE_W-1:0] inj_line;
  wire    [$clog2(TRK_VIC_RES+1)-1:0] inj_count;
  wire                                vic_fifo_ready;
  integer                             vic_i;

  always @* begin
    vic_frees = {VIC_CNT_W{1'b0}};
    for (vic_i = TRK_REQ_ENTRIES; vic_i < TRK_DEPTH; vic_i = vic_i + 1) begin
      vic_frees = vic_frees + {{(VIC_CNT_W - 1) {1'b0}}, ent_free_w[vic_i]};
    end
  end

  assign vic_cnt_d  = vic_cnt_q + {{(VIC_CNT_W - 1) {1'b0}}, act_valid_i & act_evict_i} +
      {{(VIC_CNT_W - 1) {1'b0}}, vic_claim_i} - vic_frees;
  assign vic_left_d = TRK_VIC_RES[VIC_CNT_W-1:0] - vic_cnt_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_cnt_q   <= {VIC_CNT_W{1'b0}};
      vic_room1_o <= 1'b0;
      vic_room2_o <= 1'b0;
    end else begin
      vic_cnt_q   <= vic_cnt_d;
      vic_room1_o <= (vic_left_d >= 1);
      vic_room2_o <= (vic_left_d >= 2);
    end
  end

  ehn_fifo #(
    .WIDTH(LINE_W),
    .DEPTH(TRK_VIC_RES)
  ) u_vic_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (ev_valid_i),
    .in_ready_o (vic_fifo_ready),
    .in_data_i  (ev_line_i),
    .out_valid_o(inj_valid),
    .out_ready_i(inj_fire),
    .out_data_o (inj_line),
    .count_o    (inj_count)
  );

  // T1 request: the EVICT request when selected, else the ingress's. An EVICT request is
  // never a holder (SRC_IO_B set), carries no data and reads no memory.
  wire [        SRC_W-1:0] t1_src;
  wire [      CLASS_W-1:0] t1_class;
  wire [CCP_REQ_OPC_W-1:0] t1_opcode;
  wire [    CCP_TXN_W-1:0] t1_txnid;
  wire [       LINE_W-1:0] t1_line;
  wire [    CCP_AOP_W-1:0] t1_aop;
  wire [  CCP_ASIZE_W-1:0] t1_asize;
  wire [CCP_WD_SLOT_W-1:0] t1_wslot;
  wire                     t1_rd;

  localparam [SRC_W-1:0] EVICT_SRC = 1 << SRC_IO_B;

  assign t1_src    = inj_sel ? EVICT_SRC : in_src_i;
  assign t1_class  = inj_sel ? CLASS_MESI : in_class_i;
  assign t1_opcode = inj_sel ? REQ_EVICT : in_opcode_i;
  assign t1_txnid  = inj_sel ? {CCP_TXN_W{1'b0}} : in_txnid_i;
  assign t1_line   = inj_sel ? inj_line : in_line;
  assign t1_aop    = inj_sel ? {CCP_AOP_W{1'b0}} : in_aop_i;
  assign t1_asize  = inj_sel ? {CCP_ASIZE_W{1'b0}} : in_asize_i;
  assign t1_wslot  = inj_sel ? {CCP_WD_SLOT_W{1'b0}} : in_wslot_i;
  assign t1_rd     = inj_sel ? 1'b0 : in_rd;

  // -------------------------------------------------------------------------
  // Interconnect
  // -------------------------------------------------------------------------
  wire                               lk_new_valid;
  wire                               lk_new_want;
  wire                               wake_busy;
  wire                               alloc;
  wire [                  TRK_W-1:0] alloc_idx;
  wire [              TRK_DEPTH-1:0] alloc_vec;
  wire                               t2_valid;
  wire [                  TRK_W-1:0] t2_idx;
  wire [                 LINE_W-1:0] t2_line;
  wire                               t2_rd;
  wire                               t2_hazard;
  wire [              TRK_DEPTH-1:0] t2_tail_vec;
  wire                               t2_spec_ld;
  wire [              TRK_DEPTH-1:0] ent_valid;
  wire [              TRK_DEPTH-1:0] ent_free;
  wire [              TRK_DEPTH-1:0] ent_wk_busy;
  wire [              TRK_DEPTH-1:0] ent_tail;
  wire [              TRK_DEPTH-1:0] ent_spec_live;
  wire [              TRK_DEPTH-1:0] wake_req;
  wire [              TRK_DEPTH-1:0] rd_req;
  wire [              TRK_DEPTH-1:0] wr_req;
  wire [              TRK_DEPTH-1:0] rsp_req;
  wire [       TRK_DEPTH*LINE_W-1:0] ent_line;
  wire [        TRK_DEPTH*SRC_W-1:0] ent_src;
  wire [      TRK_DEPTH*CLASS_W-1:0] ent_class;
  wire [TRK_DEPTH*CCP_REQ_OPC_W-1:0] ent_opcode;
  wire [    TRK_DEPTH*CCP_TXN_W-1:0] ent_txnid;
  wire [TRK_DEPTH*CCP_WD_SLOT_W-1:0] ent_wslot;
  wire [              TRK_DEPTH-1:0] ent_wr_poison;
  wire [TRK_DEPTH*CCP_RSP_OPC_W-1:0] ent_rsp_opc;
  wire [  TRK_DEPTH*CCP_GRANT_W-1:0] ent_rsp_grant;
  wire [    TRK_DEPTH*CCP_ACK_W-1:0] ent_rsp_ack_cnt;
  wire [TRK_DEPTH*TRK_AGE_CLS_W-1:0] age_cls;
  wire [              TRK_DEPTH-1:0] wake_gnt;
  wire                               wake_sel_valid;
  wire [                  TRK_W-1:0] wake_sel_idx;
  wire [              TRK_DEPTH-1:0] wake_sel_oh;
  wire                               wake_take;
  wire [              TRK_DEPTH-1:0] rd_gnt;
  wire                               rd_sel_valid;
  wire [                  TRK_W-1:0] rd_sel_idx;
  wire [              TRK_DEPTH-1:0] rd_sel_oh;
  wire                               rd_take;
  wire [              TRK_DEPTH-1:0] wr_gnt;
  wire                               wr_sel_valid;
  wire [                  TRK_W-1:0] wr_sel_idx;
  wire [              TRK_DEPTH-1:0] wr_sel_oh;
  wire                               wr_take;
  wire [              TRK_DEPTH-1:0] rsp_gnt;
  wire                               rsp_sel_valid;
  wire [                  TRK_W-1:0] rsp_sel_idx;
  wire [              TRK_DEPTH-1:0] rsp_sel_oh;
  wire                               rsp_take;
  wire [              TRK_DEPTH-1:0] rep_pend;
  wire [              TRK_DEPTH-1:0] rsp_crd_ok;
  wire [              TRK_DEPTH-1:0] rd_blk;
  wire [              TRK_DEPTH-1:0] ent_atomic;
  wire [              TRK_DEPTH-1:0] t2_vec;
  wire [              TRK_DEPTH-1:0] act_vec;
  wire [              TRK_DEPTH-1:0] mw_done_vec;
  wire [              TRK_DEPTH-1:0] rsp_load_vec;
  wire [              TRK_DEPTH-1:0] rd_done_vec;
  wire [              TRK_DEPTH-1:0] comp_vec;
  wire [              TRK_DEPTH-1:0] at_done_vec;
  wire [              TRK_DEPTH-1:0] tmo_mem_vec;
  wire [              TRK_DEPTH-1:0] tmo_snp_vec;
  wire [              TRK_DEPTH-1:0] mem_hs_vec;
  wire [        N_CCP*TRK_DEPTH-1:0] ccp_own;
  wire [              TRK_DEPTH-1:0] ent_iso;

  // -------------------------------------------------------------------------
  // Event decode
  // -------------------------------------------------------------------------
  ehn_trk_evt #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .N_MEM    (N_MEM),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_evt (
    .clk             (clk),
    .rst_n           (rst_n),
    .t2_valid_i      (t2_valid),
    .t2_idx_i        (t2_idx),
    .act_valid_i     (act_valid_i),
    .act_trk_i       (act_trk_i),
    .mw_done_valid_i (mw_done_valid_i),
    .mw_done_trk_i   (mw_done_trk_i),
    .rsp_load_i      (rsp_take),
    .rsp_load_idx_i  (rsp_sel_idx),
    .rd_done_valid_i (rd_done_valid_i),
    .rd_done_trk_i   (rd_done_trk_i),
    .comp_valid_i    (comp_valid_i),
    .comp_trk_i      (comp_trk_i),
    .iob_cack_valid_i(iob_cack_valid_i),
    .iob_cack_trk_i  (iob_cack_trk_i),
    .at_done_valid_i (at_done_valid_i),
    .at_done_trk_i   (at_done_trk_i),
    .tmo_err_valid_i (sm_tmo_err_valid_i),
    .tmo_err_kind_i  (sm_tmo_err_kind_i),
    .tmo_err_trk_i   (sm_tmo_err_trk_i),
    .mr_hs_i         (mr_valid_o & mr_ready_i),
    .mr_hs_trk_i     (mr_trk_o),
    .mw_hs_i         (mw_valid_o & mw_ready_i),
    .mw_hs_trk_i     (mw_trk_o),
    .sm_iso_i        (sm_iso_i),
    .ent_src_i       (ent_src),
    .t2_vec_o        (t2_vec),
    .act_vec_o       (act_vec),
    .mw_done_vec_o   (mw_done_vec),
    .rsp_load_vec_o  (rsp_load_vec),
    .rd_done_vec_o   (rd_done_vec),
    .comp_vec_o      (comp_vec),
    .at_done_vec_o   (at_done_vec),
    .tmo_mem_vec_o   (tmo_mem_vec),
    .tmo_snp_vec_o   (tmo_snp_vec),
    .mem_hs_vec_o    (mem_hs_vec),
    .ccp_own_o       (ccp_own),
    .iso_o           (ent_iso),
    .flt_comp_o      (flt_comp_o)
  );

  // -------------------------------------------------------------------------
  // Allocation, CAM and hazard resolution
  // -------------------------------------------------------------------------
  ehn_trk_alloc #(
    .DEPTH   (TRK_DEPTH),
    .LINE_W  (LINE_W),
    .REQ_MASK(TRK_REQ_MASK)
  ) u_alloc (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid_i    (in_valid_i),
    .in_ready_o    (in_ready_o),
    .in_line_i     (t1_line),
    .in_rd_i       (t1_rd),
    .inj_valid_i   (inj_valid),
    .inj_sel_o     (inj_sel),
    .lk_ready_i    (lk_ready_i),
    .lk_new_valid_o(lk_new_valid),
    .lk_new_want_o (lk_new_want),
    .lk_kill_o     (lk_kill_o),
    .wake_busy_i   (wake_busy),
    .ent_valid_i   (ent_valid),
    .ent_free_i    (ent_free),
    .ent_tail_i    (ent_tail),
    .ent_line_i    (ent_line),
    .rep_pend_i    (rep_pend),
    .wk_busy_i     (ent_wk_busy),
    .alloc_o       (alloc),
    .alloc_idx_o   (alloc_idx),
    .alloc_vec_o   (alloc_vec),
    .t2_valid_o    (t2_valid),
    .t2_idx_o      (t2_idx),
    .t2_line_o     (t2_line),
    .t2_rd_o       (t2_rd),
    .t2_hazard_o   (t2_hazard),
    .t2_tail_vec_o (t2_tail_vec)
  );

  // -------------------------------------------------------------------------
  // Entries, flags and wait chains
  // -------------------------------------------------------------------------
  ehn_trk_entry #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W),
    .SF_SETS  (SF_SETS),
    .VIC_MASK (TRK_VIC_MASK),
    .CLS_W    (TRK_AGE_CLS_W)
  ) u_entry (
    .clk              (clk),
    .rst_n            (rst_n),
    .alloc_vec_i      (alloc_vec),
    .in_src_i         (t1_src),
    .in_class_i       (t1_class),
    .in_opcode_i      (t1_opcode),
    .in_txnid_i       (t1_txnid),
    .in_line_i        (t1_line),
    .in_aop_i         (t1_aop),
    .in_asize_i       (t1_asize),
    .in_wslot_i       (t1_wslot),
    .t2_vec_i         (t2_vec),
    .t2_idx_i         (t2_idx),
    .t2_hazard_i      (t2_hazard),
    .t2_rd_i          (t2_rd),
    .t2_spec_ld_i     (t2_spec_ld),
    .t2_tail_vec_i    (t2_tail_vec),
    .act_vec_i        (act_vec),
    .act_data_src_i   (act_data_src_i),
    .act_mem_rd_i     (act_mem_rd_i),
    .act_mem_wr_i     (act_mem_wr_i),
    .act_wr_poison_i  (act_wr_poison_i),
    .act_rsp_i        (act_rsp_i),
    .act_grant_i      (act_grant_i),
    .act_ack_cnt_i    (act_ack_cnt_i),
    .act_expect_comp_i(act_expect_comp_i),
    .act_err_i        (act_err_i),
    .act_fwd_i        (act_fwd_i),
    .act_fwd_port_i   (act_fwd_port_i),
    .act_holder_i     (act_holder_i),
    .act_inv_mask_i   (act_inv_mask_i),
    .act_sf_full_i    (act_sf_full_i),
    .act_wait_i       (act_wait_i),
    .act_set_free_i   (act_set_free_i),
    .act_set_i        (act_set_i),
    .vic_room1_i      (vic_room1_o),
    .age_cls_i        (age_cls),
    .act_again_i      (act_again_i),
    .snp_done_i       (snp_done_i),
    .cmt_vec_i        (dtx_cmt_i),
    .sent_vec_i       (dtx_sent_i),
    .rd_done_vec_i    (rd_done_vec),
    .mw_done_vec_i    (mw_done_vec),
    .comp_vec_i       (comp_vec),
    .at_done_vec_i    (at_done_vec),
    .tmo_mem_vec_i    (tmo_mem_vec),
    .tmo_snp_vec_i    (tmo_snp_vec),
    .mem_hs_vec_i     (mem_hs_vec),
    .iso_i            (ent_iso),
    .wake_gnt_i       (wake_gnt),
    .rd_gnt_i         (rd_gnt),
    .wr_gnt_i         (wr_gnt),
    .rsp_gnt_i        (rsp_gnt),
    .rsp_load_vec_i   (rsp_load_vec),
    .ent_valid_o      (ent_valid),
    .ent_free_o       (ent_free),
    .ent_wk_busy_o    (ent_wk_busy),
    .ent_tail_o       (ent_tail),
    .ent_spec_live_o  (ent_spec_live),
    .ent_atomic_o     (ent_atomic),
    .wake_req_o       (wake_req),
    .rd_req_o         (rd_req),
    .wr_req_o         (wr_req),
    .rsp_req_o        (rsp_req),
    .ent_line_o       (ent_line),
    .ent_src_o        (ent_src),
    .ent_class_o      (ent_class),
    .ent_opcode_o     (ent_opcode),
    .ent_txnid_o      (ent_txnid),
    .ent_wslot_o      (ent_wslot),
    .ent_wr_poison_o  (ent_wr_poison),
    .ent_rsp_opc_o    (ent_rsp_opc),
    .ent_rsp_grant_o  (ent_rsp_grant),
    .ent_rsp_ack_cnt_o(ent_rsp_ack_cnt),
    .ent_ans_err_o    (rly_kill_o),
    .tmo_req_start_o  (tmo_req_start_o),
    .tmo_req_stop_o   (tmo_req_stop_o),
    .tmo_mem_start_o  (tmo_mem_start_o),
    .tmo_mem_stop_o   (tmo_mem_stop_o),
    .flt_late_mem_o   (flt_late_mem_o)
  );

  // -------------------------------------------------------------------------
  // Age classes and select stages: woken lookups, reads, writes and responses each grant the
  // oldest requesting age class first, round robin within the class
  // -------------------------------------------------------------------------
  ehn_trk_age #(
    .DEPTH(TRK_DEPTH),
    .CLS_W(TRK_AGE_CLS_W)
  ) u_age (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_vec_i(alloc_vec),
    .cls_o      (age_cls)
  );

  ehn_trk_sel #(
    .DEPTH(TRK_DEPTH),
    .CLS_W(TRK_AGE_CLS_W)
  ) u_wake_sel (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (wake_req),
    .cls_i      (age_cls),
    .take_i     (wake_take),
    .gnt_o      (wake_gnt),
    .sel_valid_o(wake_sel_valid),
    .sel_idx_o  (wake_sel_idx),
    .sel_oh_o   (wake_sel_oh)
  );

  ehn_trk_sel #(
    .DEPTH(TRK_DEPTH),
    .CLS_W(TRK_AGE_CLS_W)
  ) u_rd_sel (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (rd_req & ~rd_blk),
    .cls_i      (age_cls),
    .take_i     (rd_take),
    .gnt_o      (rd_gnt),
    .sel_valid_o(rd_sel_valid),
    .sel_idx_o  (rd_sel_idx),
    .sel_oh_o   (rd_sel_oh)
  );

  ehn_trk_sel #(
    .DEPTH(TRK_DEPTH),
    .CLS_W(TRK_AGE_CLS_W)
  ) u_wr_sel (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (wr_req & ~mw_blk_i),
    .cls_i      (age_cls),
    .take_i     (wr_take),
    .gnt_o      (wr_gnt),
    .sel_valid_o(wr_sel_valid),
    .sel_idx_o  (wr_sel_idx),
    .sel_oh_o   (wr_sel_oh)
  );

  ehn_trk_sel #(
    .DEPTH(TRK_DEPTH),
    .CLS_W(TRK_AGE_CLS_W)
  ) u_rsp_sel (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (rsp_req & rsp_crd_ok),
    .cls_i      (age_cls),
    .take_i     (rsp_take),
    .gnt_o      (rsp_gnt),
    .sel_valid_o(rsp_sel_valid),
    .sel_idx_o  (rsp_sel_idx),
    .sel_oh_o   (rsp_sel_oh)
  );

  // -------------------------------------------------------------------------
  // Output registers
  // -------------------------------------------------------------------------
  ehn_trk_out #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_out (
    .clk              (clk),
    .rst_n            (rst_n),
    .lk_new_valid_i   (lk_new_valid),
    .lk_new_want_i    (lk_new_want),
    .in_line_i        (t1_line),
    .in_rd_i          (t1_rd),
    .in_src_i         (t1_src),
    .in_class_i       (t1_class),
    .in_opcode_i      (t1_opcode),
    .in_txnid_i       (t1_txnid),
    .alloc_i          (alloc),
    .alloc_idx_i      (alloc_idx),
    .wake_sel_valid_i (wake_sel_valid),
    .wake_sel_idx_i   (wake_sel_idx),
    .wake_sel_oh_i    (wake_sel_oh),
    .wake_take_o      (wake_take),
    .wake_busy_o      (wake_busy),
    .lk_valid_o       (lk_valid_o),
    .lk_ready_i       (lk_ready_i),
    .lk_line_o        (lk_line_o),
    .lk_trk_o         (lk_trk_o),
    .lk_src_o         (lk_src_o),
    .lk_class_o       (lk_class_o),
    .lk_opcode_o      (lk_opcode_o),
    .lk_txnid_o       (lk_txnid_o),
    .lk_spec_rd_o     (lk_spec_rd_o),
    .t2_valid_i       (t2_valid),
    .t2_idx_i         (t2_idx),
    .t2_line_i        (t2_line),
    .t2_rd_i          (t2_rd),
    .t2_hazard_i      (t2_hazard),
    .t2_spec_ld_o     (t2_spec_ld),
    .rd_sel_valid_i   (rd_sel_valid),
    .rd_sel_idx_i     (rd_sel_idx),
    .rd_sel_oh_i      (rd_sel_oh),
    .rd_take_o        (rd_take),
    .rd_blk_o         (rd_blk),
    .dtx_rd_ok_i      (dtx_rd_ok_i),
    .mr_valid_o       (mr_valid_o),
    .mr_ready_i       (mr_ready_i),
    .mr_trk_o         (mr_trk_o),
    .mr_line_o        (mr_line_o),
    .wr_sel_valid_i   (wr_sel_valid),
    .wr_sel_idx_i     (wr_sel_idx),
    .wr_sel_oh_i      (wr_sel_oh),
    .wr_take_o        (wr_take),
    .mw_valid_o       (mw_valid_o),
    .mw_ready_i       (mw_ready_i),
    .mw_trk_o         (mw_trk_o),
    .mw_line_o        (mw_line_o),
    .mw_port_o        (mw_port_o),
    .mw_slot_o        (mw_slot_o),
    .mw_poison_o      (mw_poison_o),
    .mw_io_o          (mw_io_o),
    .mw_txnid_o       (mw_txnid_o),
    .rsp_sel_valid_i  (rsp_sel_valid),
    .rsp_sel_idx_i    (rsp_sel_idx),
    .rsp_sel_oh_i     (rsp_sel_oh),
    .rsp_take_o       (rsp_take),
    .rsp_valid_o      (rsp_valid_o),
    .rsp_ready_i      (rsp_ready_i),
    .rsp_port_o       (rsp_port_o),
    .rsp_opcode_o     (rsp_opcode_o),
    .rsp_txnid_o      (rsp_txnid_o),
    .rsp_hid_o        (rsp_hid_o),
    .rsp_grant_o      (rsp_grant_o),
    .rsp_ack_cnt_o    (rsp_ack_cnt_o),
    .rsp_io_o         (rsp_io_o),
    .rsp_crd_ret_i    (rsp_crd_ret_i),
    .rsp_crd_ok_o     (rsp_crd_ok),
    .rly_crd_ret_i    (rly_crd_ret_i),
    .rly_crd_ok_i     (rly_crd_ok_i),
    .rsp_stop_o       (rsp_stop_o),
    .iso_i            (sm_iso_i),
    .act_vec_i        (act_vec),
    .act_wd_drop_i    (act_wd_drop_i),
    .wd_rel_valid_o   (wd_rel_valid_o),
    .wd_rel_port_o    (wd_rel_port_o),
    .wd_rel_slot_o    (wd_rel_slot_o),
    .ent_line_i       (ent_line),
    .ent_spec_live_i  (ent_spec_live),
    .ent_atomic_i     (ent_atomic),
    .ccp_own_i        (ccp_own),
    .ent_src_i        (ent_src),
    .ent_class_i      (ent_class),
    .ent_opcode_i     (ent_opcode),
    .ent_txnid_i      (ent_txnid),
    .ent_wslot_i      (ent_wslot),
    .ent_wr_poison_i  (ent_wr_poison),
    .ent_rsp_opc_i    (ent_rsp_opc),
    .ent_rsp_grant_i  (ent_rsp_grant),
    .ent_rsp_ack_cnt_i(ent_rsp_ack_cnt)
  );

  assign ent_free_w = ent_free;
  assign inj_fire   = alloc & inj_sel;

  // The FIFO never fills (one entry per claim) and its count is not used.
  wire vic_fifo_unused;
  assign vic_fifo_unused = ^{inj_count, vic_fifo_ready};

  // -------------------------------------------------------------------------
  // Free event
  // -------------------------------------------------------------------------
  ehn_trk_frep #(
    .TRK_DEPTH(TRK_DEPTH),
    .SRC_W    (SRC_W)
  ) u_frep (
    .clk         (clk),
    .rst_n       (rst_n),
    .ent_free_i  (ent_free),
    .req_mask_i  (TRK_REQ_MASK),
    .ent_src_i   (ent_src),
    .rep_pend_o  (rep_pend),
    .free_valid_o(free_valid_o),
    .free_src_o  (free_src_o)
  );

  // -------------------------------------------------------------------------
  // Atomic operand capture (registered pulse from T1 of an ATOMIC)
  // -------------------------------------------------------------------------
  // Only the ingress sends ATOMIC (an EVICT request is never one), from a coherent port.
  wire op_load;

  assign op_load = alloc & ~inj_sel & (in_opcode_i == REQ_ATOMIC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_o <= 1'b0;
    end else begin
      op_valid_o <= op_load;
    end
  end

  always @(posedge clk) begin
    if (op_load) begin
      op_trk_o   <= alloc_idx;
      op_port_o  <= in_src_i[CCP_PORT_W-1:0];
      op_txnid_o <= in_txnid_i;
      op_addr_o  <= in_addr_i;
      op_aop_o   <= in_aop_i;
      op_asize_o <= in_asize_i;
      op_slot_o  <= in_wslot_i;
    end
  end

  // -------------------------------------------------------------------------
  // Status and entry records
  // -------------------------------------------------------------------------
  assign idle_o         = ~|ent_valid;
  assign trk_ent_src_o  = ent_src;
  assign trk_ent_line_o = ent_line;

endmodule
