// ehn_trk_out: tracker output registers: lookup of a woken entry, memory read, memory write,
// response and write-data release.
// Each select stage's registered one-hot (ehn_trk_sel) drives a one-hot AND-OR select
// (ehn_trk_pick) of the entry's fields into an output register, the two in different cycles.
// Lookup: a woken entry's fields are loaded into a held register and take the lookup slot
// before new requests (lk_* is a 2:1 multiplexer of that register and the admitted request).
// Read: in T2 a chain head's speculative read loads mr_* directly when the register is free and
// the read selector holds nothing (the selector, holding older reads, goes first).
// Response credits: a count per coherent port of free entries in the port's tracker response
// queue (CCP_HRSP_Q_DEPTH at reset, - 1 when rsp_* loads a response for the port, + 1 per
// rsp_crd_ret_i); rsp_crd_ok_o tells the response selector which entries' ports have two
// (an I/O requester's response goes to the I/O bridge, which never stalls: always selectable).
// An isolated port's (iso_i) entries are selectable without credit once it has stopped taking
// RSP (rsp_stop_o, also read by the snoop unit's relays); then they drop.
// Read mask: a coherent requester's read (not an ATOMIC's) is selected, or loaded in T2, only
// while direct transfer has room for its port's lines (dtx_rd_ok_i; rd_blk_o to the selector).
// Latency: T2 read in cycle t: mr_valid_o from cycle t+1. Selected entry in cycle t: output
// valid from cycle t+1 when the register is free. Stale-Put release: wd_rel_* one cycle after
// the action.
// Handshakes: valid/ready on lk, mr, mw, rsp; valid and payload held until ready; wd_rel pulse.

module ehn_trk_out (
  clk,
  rst_n,
  lk_new_valid_i,
  lk_new_want_i,
  in_line_i,
  in_rd_i,
  in_src_i,
  in_class_i,
  in_opcode_i,
  in_txnid_i,
  alloc_i,
  alloc_idx_i,
  wake_sel_valid_i,
  wake_sel_idx_i,
  wake_sel_oh_i,
  wake_take_o,
  wake_busy_o,
  lk_valid_o,
  lk_ready_i,
  lk_line_o,
  lk_trk_o,
  lk_src_o,
  lk_class_o,
  lk_opcode_o,
  lk_txnid_o,
  lk_spec_rd_o,
  t2_valid_i,
  t2_idx_i,
  t2_line_i,
  t2_rd_i,
  t2_hazard_i,
  t2_spec_ld_o,
  rd_sel_valid_i,
  rd_sel_idx_i,
  rd_sel_oh_i,
  rd_take_o,
  rd_blk_o,
  dtx_rd_ok_i,
  mr_valid_o,
  mr_ready_i,
  mr_trk_o,
  mr_line_o,
  wr_sel_valid_i,
  wr_sel_idx_i,
  wr_sel_oh_i,
  wr_take_o,
  mw_valid_o,
  mw_ready_i,
  mw_trk_o,
  mw_line_o,
  mw_port_o,
  mw_slot_o,
  mw_poison_o,
  mw_io_o,
  mw_txnid_o,
  rsp_sel_valid_i,
  rsp_sel_idx_i,
  rsp_sel_oh_i,
  rsp_take_o,
  rsp_valid_o,
  rsp_ready_i,
  rsp_port_o,
  rsp_opcode_o,
  rsp_txnid_o,
  rsp_hid_o,
  rsp_grant_o,
  rsp_ack_cnt_o,
  rsp_io_o,
  rsp_crd_ret_i,
  rsp_crd_ok_o,
  rly_crd_ret_i,
  rly_crd_ok_i,
  rsp_stop_o,
  iso_i,
  act_vec_i,
  act_wd_drop_i,
  wd_rel_valid_o,
  wd_rel_port_o,
  wd_rel_slot_o,
  ent_line_i,
  ent_spec_live_i,
  ent_atomic_i,
  ccp_own_i,
  ent_src_i,
  ent_class_i,
  ent_opcode_i,
  ent_txnid_i,
  ent_wslot_i,
  ent_wr_poison_i,
  ent_rsp_opc_i,
  ent_rsp_grant_i,
  ent_rsp_ack_cnt_i
);

  parameter N_CCP = 8;  // coherent ports (response credit counts)
  parameter TRK_DEPTH = 128;  // entries, power of 2
  parameter PA_W = 40;  // physical address width

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;

  input wire clk;
  input wire rst_n;
  // Admitted request (T1), for its lookup
  input wire lk_new_want_i;  // a new request with a free entry waits (even behind a woken one)
  input wire lk_new_valid_i;
  input wire [LINE_W-1:0] in_line_i;
  input wire in_rd_i;
  input wire [SRC_W-1:0] in_src_i;
  input wire [CLASS_W-1:0] in_class_i;
  input wire [CCP_REQ_OPC_W-1:0] in_opcode_i;
  input wire [CCP_TXN_W-1:0] in_txnid_i;
  input wire alloc_i;  // the request is allocated (T1)
  input wire [TRK_W-1:0] alloc_idx_i;
  // Wake selection
  input wire wake_sel_valid_i;
  input wire [TRK_W-1:0] wake_sel_idx_i;
  input wire [TRK_DEPTH-1:0] wake_sel_oh_i;
  output wire wake_take_o;
  output wire wake_busy_o;  // a woken lookup holds the slot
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
  // Hazard resolution (T2)
  input wire t2_valid_i;
  input wire [TRK_W-1:0] t2_idx_i;
  input wire [LINE_W-1:0] t2_line_i;
  input wire t2_rd_i;
  input wire t2_hazard_i;
  output wire t2_spec_ld_o;  // T2 read loaded into mr_*
  // Read selection and memory read request
  input wire rd_sel_valid_i;
  input wire [TRK_W-1:0] rd_sel_idx_i;
  input wire [TRK_DEPTH-1:0] rd_sel_oh_i;
  output wire rd_take_o;
  output wire [TRK_DEPTH-1:0] rd_blk_o;  // entries whose read may not be selected now
  input wire [N_CCP-1:0] dtx_rd_ok_i;  // direct transfer has a line slot for the port
  output wire mr_valid_o;
  input wire mr_ready_i;
  output wire [TRK_W-1:0] mr_trk_o;
  output wire [LINE_W-1:0] mr_line_o;
  // Write selection and memory write request
  input wire wr_sel_valid_i;
  input wire [TRK_W-1:0] wr_sel_idx_i;
  input wire [TRK_DEPTH-1:0] wr_sel_oh_i;
  output wire wr_take_o;
  output wire mw_valid_o;
  input wire mw_ready_i;
  output wire [TRK_W-1:0] mw_trk_o;
  output wire [LINE_W-1:0] mw_line_o;
  output wire [CCP_PORT_W-1:0] mw_port_o;
  output wire [CCP_WD_SLOT_W-1:0] mw_slot_o;
  output wire mw_poison_o;  // the write is poisoned
  output wire mw_io_o;  // the requester is an I/O port (mw_port_o is its index)
  output wire [CCP_TXN_W-1:0] mw_txnid_o;  // the requester's txnid (an I/O PutV's slot)
  // Response selection and response output
  input wire rsp_sel_valid_i;
  input wire [TRK_W-1:0] rsp_sel_idx_i;
  input wire [TRK_DEPTH-1:0] rsp_sel_oh_i;
  output wire rsp_take_o;
  output wire rsp_valid_o;
  input wire rsp_ready_i;
  output wire [CCP_PORT_W-1:0] rsp_port_o;
  output wire [CCP_RSP_OPC_W-1:0] rsp_opcode_o;
  output wire [CCP_TXN_W-1:0] rsp_txnid_o;
  output wire [CCP_HID_W-1:0] rsp_hid_o;
  output wire [CCP_GRANT_W-1:0] rsp_grant_o;
  output wire [CCP_ACK_W-1:0] rsp_ack_cnt_o;
  output wire rsp_io_o;  // the requester is an I/O port (rsp_port_o is its index)
  // Response credits: returned per port; per entry, its port has a credit for the selector
  input wire [N_CCP-1:0] rsp_crd_ret_i;
  output wire [TRK_DEPTH-1:0] rsp_crd_ok_o;
  // Relay credits of the snoop unit: returned per port, and two or more (registered); and
  // per port, stopped taking RSP (registered)
  input wire [N_CCP-1:0] rly_crd_ret_i;
  input wire [N_CCP-1:0] rly_crd_ok_i;
  output wire [N_CCP-1:0] rsp_stop_o;
  // Isolated coherent ports (HN_ISO, a level): their responses never wait for credits
  input wire [N_CCP-1:0] iso_i;
  // Stale-Put write-data release
  input wire [TRK_DEPTH-1:0] act_vec_i;  // action's entry, one-hot (zero without action)
  input wire act_wd_drop_i;
  output wire wd_rel_valid_o;
  output wire [CCP_PORT_W-1:0] wd_rel_port_o;
  output wire [CCP_WD_SLOT_W-1:0] wd_rel_slot_o;
  // Entry fields, entry i at [i*W +: W]
  input wire [TRK_DEPTH*LINE_W-1:0] ent_line_i;
  input wire [TRK_DEPTH-1:0] ent_spec_live_i;  // a re-lookup's read is already issued
  input wire [TRK_DEPTH-1:0] ent_atomic_i;  // the request is an ATOMIC
  input wire [N_CCP*TRK_DEPTH-1:0] ccp_own_i;  // [p*TRK_DEPTH+k]: k's requester is port p
  input wire [TRK_DEPTH*SRC_W-1:0] ent_src_i;
  input wire [TRK_DEPTH*CLASS_W-1:0] ent_class_i;
  input wire [TRK_DEPTH*CCP_REQ_OPC_W-1:0] ent_opcode_i;
  input wire [TRK_DEPTH*CCP_TXN_W-1:0] ent_txnid_i;
  input wire [TRK_DEPTH*CCP_WD_SLOT_W-1:0] ent_wslot_i;
  input wire [TRK_DEPTH-1:0] ent_wr_poison_i;
  input wire [TRK_DEPTH*CCP_RSP_OPC_W-1:0] ent_rsp_opc_i;
  input wire [TRK_DEPTH*CCP_GRANT_W-1:0] ent_rsp_grant_i;
  input wire [TRK_DEPTH*CCP_ACK_W-1:0] ent_rsp_ack_cnt_i;

  // -------------------------------------------------------------------------
  // Field selects: per stage a record of the fields it copies, one AND-OR select each
  // -------------------------------------------------------------------------
  localparam WK_REC_W = LINE_W + SRC_W + CLASS_W + CCP_REQ_OPC_W + CCP_TXN_W + 1;
  localparam MR_REC_W = LINE_W;
  localparam MW_REC_W = LINE_W + SRC_W + CCP_WD_SLOT_W + 1 + CCP_TXN_W;
  localparam RSP_REC_W = SRC_W + CCP_RSP_OPC_W + CCP_TXN_W + CCP_GRANT_W + CCP_ACK_W;
  localparam REL_REC_W = SRC_W + CCP_WD_SLOT_W + 1;

  wire [ TRK_DEPTH*WK_REC_W-1:0] wk_rec;
  wire [ TRK_DEPTH*MR_REC_W-1:0] mr_rec;
  wire [ TRK_DEPTH*MW_REC_W-1:0] mw_rec;
  wire [TRK_DEPTH*RSP_REC_W-1:0] rsp_rec;
  wire [TRK_DEPTH*REL_REC_W-1:0] rel_rec;
  wire [           WK_REC_W-1:0] wk_pick;
  wire [           MR_REC_W-1:0] mr_pick;
  wire [           MW_REC_W-1:0] mw_pick;
  wire [          RSP_REC_W-1:0] rsp_pick;
  wire [          REL_REC_W-1:0] rel_pick;

  genvar rec_g;
  generate
    for (rec_g = 0; rec_g < TRK_DEPTH; rec_g = rec_g + 1) begin : g_rec
      assign wk_rec[rec_g*WK_REC_W+:WK_REC_W] = {
        ent_line_i[rec_g*LINE_W+:LINE_W],
        ent_src_i[rec_g*SRC_W+:SRC_W],
        ent_class_i[rec_g*CLASS_W+:CLASS_W],
        ent_opcode_i[rec_g*CCP_REQ_OPC_W+:CCP_REQ_OPC_W],
        ent_txnid_i[rec_g*CCP_TXN_W+:CCP_TXN_W],
        ent_spec_live_i[rec_g]
      };
      assign mr_rec[rec_g*MR_REC_W+:MR_REC_W] = ent_line_i[rec_g*LINE_W+:LINE_W];
      assign mw_rec[rec_g*MW_REC_W+:MW_REC_W] = {
        ent_line_i[rec_g*LINE_W+:LINE_W],
        ent_src_i[rec_g*SRC_W+:SRC_W],
        ent_wslot_i[rec_g*CCP_WD_SLOT_W+:CCP_WD_SLOT_W],
        ent_wr_poison_i[rec_g],
        ent_txnid_i[rec_g*CCP_TXN_W+:CCP_TXN_W]
      };
      assign rsp_rec[rec_g*RSP_REC_W+:RSP_REC_W] = {
        ent_src_i[rec_g*SRC_W+:SRC_W],
        ent_rsp_opc_i[rec_g*CCP_RSP_OPC_W+:CCP_RSP_OPC_W],
        ent_txnid_i[rec_g*CCP_TXN_W+:CCP_TXN_W],
        ent_rsp_grant_i[rec_g*CCP_GRANT_W+:CCP_GRANT_W],
        ent_rsp_ack_cnt_i[rec_g*CCP_ACK_W+:CCP_ACK_W]
      };
      assign rel_rec[rec_g*REL_REC_W+:REL_REC_W] = {
        ent_src_i[rec_g*SRC_W+:SRC_W],
        ent_wslot_i[rec_g*CCP_WD_SLOT_W+:CCP_WD_SLOT_W],
        ent_atomic_i[rec_g]
      };
    end
  endgenerate

  ehn_trk_pick #(
    .DEPTH(TRK_DEPTH),
    .W    (WK_REC_W)
  ) u_wk_pick (
    .oh_i  (wake_sel_oh_i),
    .data_i(wk_rec),
    .data_o(wk_pick)
  );

  ehn_trk_pick #(
    .DEPTH(TRK_DEPTH),
    .W    (MR_REC_W)
  ) u_mr_pick (
    .oh_i  (rd_sel_oh_i),
    .data_i(mr_rec),
    .data_o(mr_pick)
  );

  ehn_trk_pick #(
    .DEPTH(TRK_DEPTH),
    .W    (MW_REC_W)
  ) u_mw_pick (
    .oh_i  (wr_sel_oh_i),
    .data_i(mw_rec),
    .data_o(mw_pick)
  );

  ehn_trk_pick #(
    .DEPTH(TRK_DEPTH),
    .W    (RSP_REC_W)
  ) u_rsp_pick (
    .oh_i  (rsp_sel_oh_i),
    .data_i(rsp_rec),
    .data_o(rsp_pick)
  );

  ehn_trk_pick #(
    .DEPTH(TRK_DEPTH),
    .W    (REL_REC_W)
  ) u_rel_pick (
    .oh_i  (act_vec_i),
    .data_i(rel_rec),
    .data_o(rel_pick)
  );

  wire [       LINE_W-1:0] wk_line_sel;
  wire [        SRC_W-1:0] wk_src_sel;
  wire [      CLASS_W-1:0] wk_class_sel;
  wire [CCP_REQ_OPC_W-1:0] wk_opcode_sel;
  wire [    CCP_TXN_W-1:0] wk_txnid_sel;
  wire                     wk_spec_sel;
  wire [       LINE_W-1:0] rd_sel_line;
  wire [       LINE_W-1:0] mw_line_sel;
  wire [        SRC_W-1:0] mw_src_sel;
  wire [CCP_WD_SLOT_W-1:0] mw_slot_sel;
  wire                     mw_poison_sel;
  wire [    CCP_TXN_W-1:0] mw_txnid_sel;
  wire [        SRC_W-1:0] rsp_src_sel;
  wire [CCP_RSP_OPC_W-1:0] rsp_opc_sel;
  wire [    CCP_TXN_W-1:0] rsp_txnid_sel;
  wire [  CCP_GRANT_W-1:0] rsp_grant_sel;
  wire [    CCP_ACK_W-1:0] rsp_ack_cnt_sel;
  wire [        SRC_W-1:0] rel_src_sel;
  wire [CCP_WD_SLOT_W-1:0] rel_slot_sel;
  wire                     rel_atomic_sel;

  assign {wk_line_sel, wk_src_sel, wk_class_sel, wk_opcode_sel, wk_txnid_sel, wk_spec_sel} =
      wk_pick;
  assign rd_sel_line = mr_pick;
  assign {mw_line_sel, mw_src_sel, mw_slot_sel, mw_poison_sel, mw_txnid_sel} = mw_pick;
  assign {rsp_src_sel, rsp_opc_sel, rsp_txnid_sel, rsp_grant_sel, rsp_ack_cnt_sel} = rsp_pick;
  assign {rel_src_sel, rel_slot_sel, rel_atomic_sel} = rel_pick;

  // -------------------------------------------------------------------------
  // Lookup: woken entry register, then the lookup slot multiplexer
  // -------------------------------------------------------------------------
  reg                      wk_valid_q;
  reg                      wk_valid_d;
  reg  [        TRK_W-1:0] wk_idx_q;
  reg  [       LINE_W-1:0] wk_line_q;
  reg  [        SRC_W-1:0] wk_src_q;
  reg  [      CLASS_W-1:0] wk_class_q;
  reg  [CCP_REQ_OPC_W-1:0] wk_opcode_q;
  reg  [    CCP_TXN_W-1:0] wk_txnid_q;
  reg                      wk_spec_q;
  wire                     wk_fire;

  assign wk_fire = wk_valid_q & lk_ready_i;
  // The woken-lookup register loads when it is empty, but never while a new request's lookup
  // is offered and not yet taken (its payload must hold until ready). When its lookup is taken
  // while a new request waits, it does not reload: the next lookup is the new request's, so
  // a new request waits for at most one woken lookup.
  assign wake_take_o = wake_sel_valid_i & (wk_valid_q ? (lk_ready_i & ~lk_new_want_i) :
                                                        (lk_ready_i | ~lk_new_valid_i));
  assign wake_busy_o = wk_valid_q;

  always @* begin
    wk_valid_d = wk_valid_q;
    if (wk_fire) begin
      wk_valid_d = 1'b0;
    end
    if (wake_take_o) begin
      wk_valid_d = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_valid_q <= 1'b0;
    end else begin
      wk_valid_q <= wk_valid_d;
    end
  end

  always @(posedge clk) begin
    if (wake_take_o) begin
      wk_idx_q    <= wake_sel_idx_i;
      wk_line_q   <= wk_line_sel;
      wk_src_q    <= wk_src_sel;
      wk_class_q  <= wk_class_sel;
      wk_opcode_q <= wk_opcode_sel;
      wk_txnid_q  <= wk_txnid_sel;
      wk_spec_q   <= wk_spec_sel;
    end
  end

  // A woken entry's lookup is a re-lookup: it never carries a speculative read.
  assign lk_valid_o   = wk_valid_q | lk_new_valid_i;
  assign lk_line_o    = wk_valid_q ? wk_line_q : in_line_i;
  assign lk_trk_o     = wk_valid_q ? wk_idx_q : alloc_idx_i;
  assign lk_src_o     = wk_valid_q ? wk_src_q : in_src_i;
  assign lk_class_o   = wk_valid_q ? wk_class_q : in_class_i;
  assign lk_opcode_o  = wk_valid_q ? wk_opcode_q : in_opcode_i;
  assign lk_txnid_o   = wk_valid_q ? wk_txnid_q : in_txnid_i;
  // A woken chain head has had no read; a full-set re-lookup announces its speculative read.
  assign lk_spec_rd_o = wk_valid_q ? wk_spec_q : in_rd_i;

  // -------------------------------------------------------------------------
  // Memory read request
  // -------------------------------------------------------------------------
  reg                      mr_valid_q;
  reg                      mr_valid_d;
  reg     [     TRK_W-1:0] mr_trk_q;
  reg     [    LINE_W-1:0] mr_line_q;
  wire                     mr_free;
  wire                     mr_load;
  wire                     t2_rd_ok;  // the T2 read may load mr_* (not masked)

  // -------------------------------------------------------------------------
  // Read mask by direct-transfer line slots
  // -------------------------------------------------------------------------
  // dtx_rd_ok_i[p] (registered in direct transfer) promises room for three more port-p lines
  // than have been handed over on mr_*: between its selection and its mr_* handshake a read
  // waits in the read selector's stage or in mr_* (at most two reads in all), and a third is
  // selected only while the flag is 1. A masked read is a coherent requester's, not an
  // ATOMIC's.
  reg     [CCP_PORT_W-1:0] t2_port_q;  // T2 request's port
  reg                      t2_mask_q;  // T2 request's read is masked (coherent, not ATOMIC)
  reg     [ TRK_DEPTH-1:0] rd_blk;
  reg                      t2_port_ok;  // the flag of the T2 request's port
  wire    [     N_CCP-1:0] t2_port_vec;  // the T2 request's port, one-hot
  integer                  rdm_i;

  always @(posedge clk) begin
    if (alloc_i) begin
      t2_port_q <= in_src_i[CCP_PORT_W-1:0];
      t2_mask_q <= ~in_src_i[SRC_IO_B] & (in_opcode_i != REQ_ATOMIC);
    end
  end

  genvar rdm_g;
  generate
    for (rdm_g = 0; rdm_g < N_CCP; rdm_g = rdm_g + 1) begin : g_rd_port
      localparam [CCP_PORT_W-1:0] PORT_IDX = rdm_g;
      assign t2_port_vec[rdm_g] = (t2_port_q == PORT_IDX);
    end
  endgenerate

  always @* begin
    rd_blk     = {TRK_DEPTH{1'b0}};
    t2_port_ok = 1'b0;
    for (rdm_i = 0; rdm_i < N_CCP; rdm_i = rdm_i + 1) begin
      rd_blk = rd_blk | (ccp_own_i[rdm_i*TRK_DEPTH+:TRK_DEPTH] & ~ent_atomic_i &
                         {TRK_DEPTH{~dtx_rd_ok_i[rdm_i]}});
      t2_port_ok = t2_port_ok | (t2_port_vec[rdm_i] & dtx_rd_ok_i[rdm_i]);
    end
  end

  assign t2_rd_ok     = ~t2_mask_q | t2_port_ok;
  assign rd_blk_o     = rd_blk;


  assign mr_free      = ~mr_valid_q | mr_ready_i;
  assign rd_take_o    = rd_sel_valid_i & mr_free;
  assign t2_spec_ld_o = t2_valid_i & ~t2_hazard_i & t2_rd_i & mr_free & ~rd_sel_valid_i & t2_rd_ok;
  assign mr_load      = rd_take_o | t2_spec_ld_o;

  always @* begin
    mr_valid_d = mr_valid_q;
    if (mr_ready_i) begin
      mr_valid_d = 1'b0;
    end
    if (mr_load) begin
      mr_valid_d = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr_valid_q <= 1'b0;
    end else begin
      mr_valid_q <= mr_valid_d;
    end
  end

  always @(posedge clk) begin
    if (mr_load) begin
      mr_trk_q  <= t2_spec_ld_o ? t2_idx_i : rd_sel_idx_i;
      mr_line_q <= t2_spec_ld_o ? t2_line_i : rd_sel_line;
    end
  end

  assign mr_valid_o = mr_valid_q;
  assign mr_trk_o   = mr_trk_q;
  assign mr_line_o  = mr_line_q;

  // -------------------------------------------------------------------------
  // Memory write request
  // -------------------------------------------------------------------------
  reg                      mw_valid_q;
  reg                      mw_valid_d;
  reg  [        TRK_W-1:0] mw_trk_q;
  reg  [       LINE_W-1:0] mw_line_q;
  reg  [   CCP_PORT_W-1:0] mw_port_q;
  reg  [CCP_WD_SLOT_W-1:0] mw_slot_q;
  reg                      mw_poison_q;
  reg                      mw_io_q;
  reg  [    CCP_TXN_W-1:0] mw_txnid_q;
  wire                     mw_free;
  wire [   CCP_PORT_W-1:0] mw_port_sel;  // src[3:0]: the coherent port

  assign mw_free     = ~mw_valid_q | mw_ready_i;
  assign wr_take_o   = wr_sel_valid_i & mw_free;
  assign mw_port_sel = mw_src_sel[CCP_PORT_W-1:0];

  always @* begin
    mw_valid_d = mw_valid_q;
    if (mw_ready_i) begin
      mw_valid_d = 1'b0;
    end
    if (wr_take_o) begin
      mw_valid_d = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mw_valid_q <= 1'b0;
    end else begin
      mw_valid_q <= mw_valid_d;
    end
  end

  always @(posedge clk) begin
    if (wr_take_o) begin
      mw_trk_q    <= wr_sel_idx_i;
      mw_line_q   <= mw_line_sel;
      mw_port_q   <= mw_port_sel;
      mw_slot_q   <= mw_slot_sel;
      mw_poison_q <= mw_poison_sel;
      mw_io_q     <= mw_src_sel[SRC_IO_B];
      mw_txnid_q  <= mw_txnid_sel;
    end
  end

  assign mw_valid_o  = mw_valid_q;
  assign mw_trk_o    = mw_trk_q;
  assign mw_line_o   = mw_line_q;
  assign mw_port_o   = mw_port_q;
  assign mw_slot_o   = mw_slot_q;
  assign mw_poison_o = mw_poison_q;
  assign mw_io_o     = mw_io_q;
  assign mw_txnid_o  = mw_txnid_q;

  // -------------------------------------------------------------------------
  // Response output
  // -------------------------------------------------------------------------
  // rsp_ready_i may depend on rsp_port_o: the payload changes only when the register loads,
  // which is when it is empty or its response is taken.
  reg                      rsp_valid_q;
  reg                      rsp_valid_d;
  reg  [   CCP_PORT_W-1:0] rsp_port_q;
  reg  [CCP_RSP_OPC_W-1:0] rsp_opcode_q;
  reg  [    CCP_TXN_W-1:0] rsp_txnid_q;
  reg  [    CCP_HID_W-1:0] rsp_hid_q;
  reg  [  CCP_GRANT_W-1:0] rsp_grant_q;
  reg  [    CCP_ACK_W-1:0] rsp_ack_cnt_q;
  reg                      rsp_io_q;
  wire                     rsp_free;
  wire                     rsp_io_sel;  // src[SRC_IO_B]: the requester is an I/O port
  wire [   CCP_PORT_W-1:0] rsp_port_sel;  // src[3:0]: the coherent port
  wire [    CCP_HID_W-1:0] rsp_hid_sel;
  wire [    CCP_HID_W-1:0] rsp_hid_out;

  assign rsp_free     = ~rsp_valid_q | rsp_ready_i;
  assign rsp_take_o   = rsp_sel_valid_i & rsp_free;
  assign rsp_port_sel = rsp_src_sel[CCP_PORT_W-1:0];
  assign rsp_io_sel   = rsp_src_sel[SRC_IO_B];

  // The home ID is the entry index, zero-extended to the port's field.
  generate
    if (TRK_W < CCP_HID_W) begin : g_hid_ext
      assign rsp_hid_sel = {{(CCP_HID_W - TRK_W) {1'b0}}, rsp_sel_idx_i};
    end else begin : g_hid_full
      assign rsp_hid_sel = rsp_sel_idx_i;
    end
  endgenerate

  // Only a GRANT carries the home ID (the client returns it in its COMP_ACK); every other
  // response (PUT_ACK, COMP, RSPH_ERR) carries hid zero (doc/coherent_port.rst, Links).
  assign rsp_hid_out = (rsp_opc_sel == RSPH_GRANT) ? rsp_hid_sel : {CCP_HID_W{1'b0}};

  // An isolated port's response taken while the port has stopped taking RSP is dropped (not
  // loaded, no credit used): such a client holds no entry and no response slot. A client that
  // takes RSP is waited for, so it gets every answer.
  wire [N_CCP-1:0] rsp_crd_ok;  // registered: the port has two credits or more
  wire [N_CCP-1:0] rsp_stop;  // registered: the port has stopped taking RSP
  wire [N_CCP-1:0] rsp_drop_port;
  wire             rsp_drop;

  genvar drp_p;
  generate
    for (drp_p = 0; drp_p < N_CCP; drp_p = drp_p + 1) begin : g_rsp_drop
      localparam [CCP_PORT_W-1:0] DRP_IDX = drp_p;
      assign rsp_drop_port[drp_p] = iso_i[drp_p] & rsp_stop[drp_p] & (rsp_port_sel == DRP_IDX);
    end
  endgenerate

  assign rsp_drop = ~rsp_io_sel & (|rsp_drop_port);

  always @* begin
    rsp_valid_d = rsp_valid_q;
    if (rsp_ready_i) begin
      rsp_valid_d = 1'b0;
    end
    if (rsp_take_o & ~rsp_drop) begin
      rsp_valid_d = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always @(posedge clk) begin
    if (rsp_take_o & ~rsp_drop) begin
      rsp_port_q    <= rsp_port_sel;
      rsp_opcode_q  <= rsp_opc_sel;
      rsp_txnid_q   <= rsp_txnid_sel;
      rsp_hid_q     <= rsp_hid_out;
      rsp_grant_q   <= rsp_grant_sel;
      rsp_ack_cnt_q <= rsp_ack_cnt_sel;
      rsp_io_q      <= rsp_io_sel;
    end
  end

  // Response credits. The count is the port's free tracker-queue entries minus the response
  // in rsp_*; the selection in flight (granted last cycle, loaded now) is not yet counted,
  // so an entry is selectable only while its port has two credits. With that, rsp_ready_i
  // is high for every response rsp_* holds, and no port's full queue stalls this register.
  // Stopped taking RSP: fewer than two response credits or fewer than two relay credits, and
  // neither kind returned, for RSP_STOP_CYC cycles in a row (doc/units/safety.rst, Port
  // isolation). A returned credit of either kind ends it at once. The relays of the port
  // (snoop unit) are dropped from the same flag, so both kinds of response stop waiting for
  // a client that has stopped taking RSP in the same cycle.
  localparam RSP_CRD_W = $clog2(CCP_HRSP_Q_DEPTH + 1);
  localparam [RSP_CRD_W-1:0] RSP_CRD_INIT = CCP_HRSP_Q_DEPTH;
  localparam [RSP_CRD_W-1:0] RSP_CRD_MIN = 2;
  localparam RSP_STOP_CYC = 256;
  localparam RSP_STOP_W = $clog2(RSP_STOP_CYC + 1);
  localparam [RSP_STOP_W-1:0] RSP_STOP_MAX = RSP_STOP_CYC;

  genvar crd_p;
  generate
    for (crd_p = 0; crd_p < N_CCP; crd_p = crd_p + 1) begin : g_rsp_crd
      reg  [ RSP_CRD_W-1:0] crd_q;
      reg  [ RSP_CRD_W-1:0] crd_d;
      reg                   ok_q;
      reg  [RSP_STOP_W-1:0] wait_q;  // cycles without credit, none returned
      reg  [RSP_STOP_W-1:0] wait_d;
      reg                   stop_q;  // wait_q == RSP_STOP_MAX, from its own flop
      wire                  take;

      assign take = rsp_take_o & ~rsp_drop & ~rsp_io_sel & (rsp_port_sel == crd_p);

      always @* begin
        crd_d = crd_q;
        if (take & ~rsp_crd_ret_i[crd_p]) begin
          crd_d = crd_q - 1'b1;
        end
        if (~take & rsp_crd_ret_i[crd_p]) begin
          crd_d = crd_q + 1'b1;
        end
      end

      always @* begin
        wait_d = wait_q;
        if ((ok_q & rly_crd_ok_i[crd_p]) | rsp_crd_ret_i[crd_p] | rly_crd_ret_i[crd_p]) begin
          wait_d = {RSP_STOP_W{1'b0}};
        end else if (wait_q != RSP_STOP_MAX) begin
          wait_d = wait_q + 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          crd_q  <= RSP_CRD_INIT;
          ok_q   <= 1'b1;
          wait_q <= {RSP_STOP_W{1'b0}};
          stop_q <= 1'b0;
        end else begin
          crd_q  <= crd_d;
          ok_q   <= crd_d >= RSP_CRD_MIN;
          wait_q <= wait_d;
          stop_q <= wait_d == RSP_STOP_MAX;
        end
      end

      assign rsp_crd_ok[crd_p] = ok_q;
      assign rsp_stop[crd_p]   = stop_q;
    end
  endgenerate

  // Per entry: the credit flag of its port (or, isolated, its stop flag), an AND-OR over the
  // coherent ports of the entry's requester one-hot; an I/O requester's response is always
  // selectable (the I/O bridge never stalls it).
  reg     [TRK_DEPTH-1:0] rsp_crd_ok_ent;
  wire    [    N_CCP-1:0] rsp_port_ok;  // the port's entries are selectable
  integer                 crd_i;

  assign rsp_port_ok = rsp_crd_ok | (iso_i & rsp_stop);
  assign rsp_stop_o  = rsp_stop;

  always @* begin
    rsp_crd_ok_ent = {TRK_DEPTH{1'b0}};
    for (crd_i = 0; crd_i < N_CCP; crd_i = crd_i + 1) begin
      rsp_crd_ok_ent = rsp_crd_ok_ent | (ccp_own_i[crd_i*TRK_DEPTH+:TRK_DEPTH] &
                                         {TRK_DEPTH{rsp_port_ok[crd_i]}});
    end
  end

  genvar ent_c;
  generate
    for (ent_c = 0; ent_c < TRK_DEPTH; ent_c = ent_c + 1) begin : g_ent_crd
      assign rsp_crd_ok_o[ent_c] = ent_src_i[ent_c*SRC_W+SRC_IO_B] | rsp_crd_ok_ent[ent_c];
    end
  endgenerate

  assign rsp_valid_o   = rsp_valid_q;
  assign rsp_port_o    = rsp_port_q;
  assign rsp_opcode_o  = rsp_opcode_q;
  assign rsp_txnid_o   = rsp_txnid_q;
  assign rsp_hid_o     = rsp_hid_q;
  assign rsp_grant_o   = rsp_grant_q;
  assign rsp_ack_cnt_o = rsp_ack_cnt_q;
  assign rsp_io_o      = rsp_io_q;

  // -------------------------------------------------------------------------
  // Stale-Put write-data release (registered pulse)
  // -------------------------------------------------------------------------
  reg                      wd_rel_valid_q;
  reg  [   CCP_PORT_W-1:0] wd_rel_port_q;
  reg  [CCP_WD_SLOT_W-1:0] wd_rel_slot_q;
  wire                     wd_rel_load;
  wire [   CCP_PORT_W-1:0] wd_rel_port_sel;  // src[3:0]: the coherent port

  // An I/O requester's write data is held by the I/O bridge, which frees it at COMP or ERR:
  // no release for it (its port index is an I/O port's, not a coherent port's). An ATOMIC's
  // operand slot is released by the atomic unit (op_rel_*, one cycle after op_valid_o), so no
  // second release for it.
  assign wd_rel_load     = (|act_vec_i) & act_wd_drop_i & ~rel_src_sel[SRC_IO_B] & ~rel_atomic_sel;
  assign wd_rel_port_sel = rel_src_sel[CCP_PORT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_rel_valid_q <= 1'b0;
    end else begin
      wd_rel_valid_q <= wd_rel_load;
    end
  end

  always @(posedge clk) begin
    if (wd_rel_load) begin
      wd_rel_port_q <= wd_rel_port_sel;
      wd_rel_slot_q <= rel_slot_sel;
    end
  end

  assign wd_rel_valid_o = wd_rel_valid_q;
  assign wd_rel_port_o  = wd_rel_port_q;
  assign wd_rel_slot_o  = wd_rel_slot_q;

endmodule
