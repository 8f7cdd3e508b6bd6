// ehn_trk_entry: tracker entry storage, per-entry progress flags and line wait chains.
// Each entry holds its request (written at allocation, end of T1), its response payload
// (written by the protocol engine action, or RSPH_ERR by an error completion) and a next
// pointer (written in the successor's T2). Flags are bit vectors over the entries; every event
// arrives decoded (ehn_trk_evt), so several events for one entry in one cycle all apply. An
// entry frees when complete: action received, no read or write needed or outstanding, no
// COMP_ACK, snoop answer or atomic done awaited and no response pending or selected. While
// the snoop wait is set the write is not requested and a PUT_ACK or COMP is held (GRANT is
// not). Isolation turns the requester's answer into RSPH_ERR, and a timeout error (kind MEM
// or SNP) an answer that needs what timed out, but a timeout never after a line of the entry
// was committed (cmt_vec_i), an isolation never after its DATA was on the link (sent_vec_i)
// (doc/units/tracker.rst, Error completion and Isolation); a Get so answered then repairs the
// directory with one or two RmvI / RmvS lookups of its own before it frees. A freeing entry
// with a successor wakes it (ehn_trk_wake, one per cycle). An entry answered RSPH_ERR, for any
// cause, is flagged to the snoop unit (ent_ans_err_o) until it is allocated again.
// Timing: flag update from decoded vectors in one stage; completion is a register formed
// from the flags' next values; one next pointer is selected and decoded.
// Latency: flags set in cycle t are visible in cycle t+1; an entry whose last condition
// clears in cycle t frees in cycle t+1 (ent_free_o). Timeout events are registered (t+1).
// Handshakes: none; all inputs are single-cycle strobes, levels or one-hot grants.

module ehn_trk_entry (
  clk,
  rst_n,
  alloc_vec_i,
  in_src_i,
  in_class_i,
  in_opcode_i,
  in_txnid_i,
  in_line_i,
  in_aop_i,
  in_asize_i,
  in_wslot_i,
  t2_vec_i,
  t2_idx_i,
  t2_hazard_i,
  t2_rd_i,
  t2_spec_ld_i,
  t2_tail_vec_i,
  act_vec_i,
  act_data_src_i,
  act_mem_rd_i,
  act_mem_wr_i,
  act_wr_poison_i,
  act_rsp_i,
  act_grant_i,
  act_ack_cnt_i,
  act_expect_comp_i,
  act_err_i,
  act_fwd_i,
  act_fwd_port_i,
  act_holder_i,
  act_inv_mask_i,
  act_sf_full_i,
  act_wait_i,
  act_set_free_i,
  act_set_i,
  vic_room1_i,
  age_cls_i,
  act_again_i,
  snp_done_i,
  cmt_vec_i,
  sent_vec_i,
  rd_done_vec_i,
  mw_done_vec_i,
  comp_vec_i,
  at_done_vec_i,
  tmo_mem_vec_i,
  tmo_snp_vec_i,
  mem_hs_vec_i,
  iso_i,
  wake_gnt_i,
  rd_gnt_i,
  wr_gnt_i,
  rsp_gnt_i,
  rsp_load_vec_i,
  ent_valid_o,
  ent_free_o,
  ent_wk_busy_o,
  ent_tail_o,
  ent_spec_live_o,
  ent_atomic_o,
  wake_req_o,
  rd_req_o,
  wr_req_o,
  rsp_req_o,
  ent_line_o,
  ent_src_o,
  ent_class_o,
  ent_opcode_o,
  ent_txnid_o,
  ent_wslot_o,
  ent_wr_poison_o,
  ent_rsp_opc_o,
  ent_rsp_grant_o,
  ent_rsp_ack_cnt_o,
  ent_ans_err_o,
  tmo_req_start_o,
  tmo_req_stop_o,
  tmo_mem_start_o,
  tmo_mem_stop_o,
  flt_late_mem_o
);

  parameter N_CCP = 8;  // coherent ports (width of the invalidation mask)
  parameter TRK_DEPTH = 128;  // entries, power of 2
  parameter PA_W = 40;  // physical address width
  parameter SF_SETS = 2048;  // snoop-filter sets (way-free events name a set)
  parameter [TRK_DEPTH-1:0] VIC_MASK = {TRK_DEPTH{1'b0}};  // victim entries
  parameter CLS_W = 3;  // age-class thermometer bits per entry (ehn_trk_age)

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam SET_W = $clog2(SF_SETS);

  input wire clk;
  input wire rst_n;
  // Allocation (T1): one-hot entry and the request fields
  input wire [TRK_DEPTH-1:0] alloc_vec_i;
  input wire [SRC_W-1:0] in_src_i;
  input wire [CLASS_W-1:0] in_class_i;
  input wire [CCP_REQ_OPC_W-1:0] in_opcode_i;
  input wire [CCP_TXN_W-1:0] in_txnid_i;
  input wire [LINE_W-1:0] in_line_i;
  input wire [CCP_AOP_W-1:0] in_aop_i;
  input wire [CCP_ASIZE_W-1:0] in_asize_i;
  input wire [CCP_WD_SLOT_W-1:0] in_wslot_i;
  // Hazard resolution (T2)
  input wire [TRK_DEPTH-1:0] t2_vec_i;  // the entry in T2, one-hot (zero when none)
  input wire [TRK_W-1:0] t2_idx_i;  // that entry
  input wire t2_hazard_i;  // it is parked in a chain
  input wire t2_rd_i;  // it reads memory
  input wire t2_spec_ld_i;  // its read went to mr_* now
  input wire [TRK_DEPTH-1:0] t2_tail_vec_i;  // the tail it is linked behind
  // Protocol engine action (entry one-hot in act_vec_i) and its fields
  input wire [TRK_DEPTH-1:0] act_vec_i;
  input wire [DSRC_W-1:0] act_data_src_i;
  input wire act_mem_rd_i;
  input wire act_mem_wr_i;
  input wire act_wr_poison_i;  // with act_mem_wr_i: the entry's write is poisoned
  input wire [RSPK_W-1:0] act_rsp_i;
  input wire [CCP_GRANT_W-1:0] act_grant_i;
  input wire [CCP_ACK_W-1:0] act_ack_cnt_i;
  input wire act_expect_comp_i;
  input wire act_err_i;
  input wire [SNPK_W-1:0] act_fwd_i;  // forward to the owner or forwarder
  input wire [CCP_PORT_W-1:0] act_fwd_port_i;  // ... that port
  input wire act_holder_i;  // the requester was a holder before this action (relation H)
  input wire [N_CCP-1:0] act_inv_mask_i;  // Inv to these clients
  input wire act_sf_full_i;
  input wire [WAIT_W-1:0] act_wait_i;  // with act_sf_full_i: which event the entry waits for
  input wire act_set_free_i;  // the action's update emptied a way of the set act_set_i
  input wire [SET_W-1:0] act_set_i;
  input wire vic_room1_i;  // a victim entry is neither used nor claimed (registered)
  // Age class of every entry (ehn_trk_age): the oldest waiter is woken first
  input wire [TRK_DEPTH*CLS_W-1:0] age_cls_i;
  input wire act_again_i;  // recall step: look up again when done instead of freeing
  // Events, decoded over the entries
  input wire [TRK_DEPTH-1:0] snp_done_i;  // snoop answers collected (snoop unit), any number
  input wire [TRK_DEPTH-1:0] cmt_vec_i;  // a line committed: no timeout drops it (direct transfer)
  input wire [TRK_DEPTH-1:0] sent_vec_i;  // a DATA on the requester's link (direct transfer)
  input wire [TRK_DEPTH-1:0] rd_done_vec_i;  // memory read delivered or dropped
  input wire [TRK_DEPTH-1:0] mw_done_vec_i;  // write in the write-back buffer
  input wire [TRK_DEPTH-1:0] comp_vec_i;  // COMP_ACK of the entry's requester
  input wire [TRK_DEPTH-1:0] at_done_vec_i;  // atomic result written
  input wire [TRK_DEPTH-1:0] tmo_mem_vec_i;  // memory timeout error
  input wire [TRK_DEPTH-1:0] tmo_snp_vec_i;  // snoop timeout error
  input wire [TRK_DEPTH-1:0] mem_hs_vec_i;  // AR or AW issued
  input wire [TRK_DEPTH-1:0] iso_i;  // the entry's requester is isolated (level)
  // Selector grants (one-hot) and response output load
  input wire [TRK_DEPTH-1:0] wake_gnt_i;
  input wire [TRK_DEPTH-1:0] rd_gnt_i;
  input wire [TRK_DEPTH-1:0] wr_gnt_i;
  input wire [TRK_DEPTH-1:0] rsp_gnt_i;
  input wire [TRK_DEPTH-1:0] rsp_load_vec_i;  // rsp_* register loads this entry's response
  // Entry state
  output wire [TRK_DEPTH-1:0] ent_valid_o;
  output wire [TRK_DEPTH-1:0] ent_free_o;  // complete: frees this cycle
  // Freed chain heads whose successor is not woken yet: not allocatable next cycle
  output wire [TRK_DEPTH-1:0] ent_wk_busy_o;
  output wire [TRK_DEPTH-1:0] ent_tail_o;
  output wire [TRK_DEPTH-1:0] ent_spec_live_o;  // speculative read not yet decided
  output wire [TRK_DEPTH-1:0] ent_atomic_o;  // the request is an ATOMIC
  output wire [TRK_DEPTH-1:0] wake_req_o;  // woken, re-lookup needed
  output wire [TRK_DEPTH-1:0] rd_req_o;  // memory read needed
  output wire [TRK_DEPTH-1:0] wr_req_o;  // memory write needed
  output wire [TRK_DEPTH-1:0] rsp_req_o;  // response ready to send
  // Entry fields, entry i at [i*W +: W]
  output wire [TRK_DEPTH*LINE_W-1:0] ent_line_o;
  output wire [TRK_DEPTH*SRC_W-1:0] ent_src_o;
  output wire [TRK_DEPTH*CLASS_W-1:0] ent_class_o;
  output wire [TRK_DEPTH*CCP_REQ_OPC_W-1:0] ent_opcode_o;
  output wire [TRK_DEPTH*CCP_TXN_W-1:0] ent_txnid_o;
  output wire [TRK_DEPTH*CCP_WD_SLOT_W-1:0] ent_wslot_o;
  output wire [TRK_DEPTH-1:0] ent_wr_poison_o;  // the entry's memory write is poisoned
  output wire [TRK_DEPTH*CCP_RSP_OPC_W-1:0] ent_rsp_opc_o;
  output wire [TRK_DEPTH*CCP_GRANT_W-1:0] ent_rsp_grant_o;
  output wire [TRK_DEPTH*CCP_ACK_W-1:0] ent_rsp_ack_cnt_o;
  // The entry's requester is answered RSPH_ERR (registered level, kept until reallocation)
  output wire [TRK_DEPTH-1:0] ent_ans_err_o;
  // Timeout events to the safety manager (registered pulses)
  output reg [TRK_DEPTH-1:0] tmo_req_start_o;  // entry allocated
  output reg [TRK_DEPTH-1:0] tmo_req_stop_o;  // entry freed
  output reg [TRK_DEPTH-1:0] tmo_mem_start_o;  // AR or AW of the entry issued
  output reg [TRK_DEPTH-1:0] tmo_mem_stop_o;  // its write done, no access outstanding
  // A read or write done of an entry after its memory timeout (the late R or B, dropped)
  output reg [TRK_DEPTH-1:0] flt_late_mem_o;

  // -------------------------------------------------------------------------
  // Action decode
  // -------------------------------------------------------------------------
  // An illegal request (act_err_i), and one whose lookup was uncorrectable, gets only its
  // error response (act_rsp_i = RSPK_ERR): no read, write, completion or snoop wait is
  // recorded, and the entry completes once RSPH_ERR is in the rsp_* register.
  // A miss in a full snoop-filter set (act_sf_full_i) records nothing either: the entry waits
  // for the event its act_wait_i names (WAIT_NOW: none) and then looks up again, without a
  // speculative read (the engine dropped the first one's data).
  wire                     act_ok;
  wire                     act_rsp_grant;
  wire                     act_rsp_ack;
  wire                     act_rsp_err;
  wire                     act_rsp_any;
  wire                     act_rsp_mem;
  wire                     act_rsp_data;  // DATA from memory or an owner, sent by direct transfer
  reg  [CCP_RSP_OPC_W-1:0] act_rsp_opc;
  wire [  CCP_GRANT_W-1:0] act_rsp_grant_val;
  wire [    CCP_ACK_W-1:0] act_rsp_ack_val;

  assign act_ok        = ~act_err_i & ~act_sf_full_i;
  assign act_rsp_grant = act_ok & (act_rsp_i == RSPK_GRANT);
  assign act_rsp_ack   = act_ok & ((act_rsp_i == RSPK_PUT_ACK) | (act_rsp_i == RSPK_COMP));
  assign act_rsp_err   = (act_rsp_i == RSPK_ERR);
  assign act_rsp_any   = act_rsp_grant | act_rsp_ack | act_rsp_err;
  // DATA from memory (sent by direct transfer): after a memory timeout it becomes RSPH_ERR.
  assign act_rsp_mem   = act_ok & (act_rsp_i == RSPK_DATA) & (act_data_src_i == DSRC_MEM);
  assign act_rsp_data  = act_ok & (act_rsp_i == RSPK_DATA);

  // The action's own RSPK_ERR is written as RSPH_ERR by ans_err_set (below), with every
  // other RSPH_ERR of the entry.
  always @* begin
    act_rsp_opc = RSPH_GRANT;
    if (act_rsp_i == RSPK_PUT_ACK) begin
      act_rsp_opc = RSPH_PUT_ACK;
    end
    if (act_rsp_i == RSPK_COMP) begin
      act_rsp_opc = RSPH_COMP;
    end
  end

  // Grant and ack count are carried by GRANT only and are zero in other responses.
  assign act_rsp_grant_val = act_rsp_grant ? act_grant_i : {CCP_GRANT_W{1'b0}};
  assign act_rsp_ack_val   = act_rsp_grant ? act_ack_cnt_i : {CCP_ACK_W{1'b0}};

  // The snoop unit issues a forward or invalidations for this action and pulses snp_done_i
  // for the entry once every answer is collected and every relay sent.
  wire act_snp;
  wire act_fwd;

  assign act_fwd = act_ok & (act_fwd_i != SNPK_NONE);
  assign act_snp = act_fwd | (act_ok & (|act_inv_mask_i));

  // -------------------------------------------------------------------------
  // Flags
  // -------------------------------------------------------------------------
  reg  [TRK_DEPTH-1:0] valid_q;  // entry allocated
  reg  [TRK_DEPTH-1:0] tail_q;  // last entry of its line's chain
  reg  [TRK_DEPTH-1:0] has_next_q;  // a successor is linked (next_q valid)
  reg  [TRK_DEPTH-1:0] wake_q;  // woken chain head waiting for its re-lookup
  reg  [TRK_DEPTH-1:0] act_done_q;  // protocol engine action received
  reg  [TRK_DEPTH-1:0] rd_need_q;  // memory read to issue
  reg  [TRK_DEPTH-1:0] rd_out_q;  // memory read issued, read done not yet seen
  reg  [TRK_DEPTH-1:0] wr_need_q;  // memory write to issue
  reg  [TRK_DEPTH-1:0] wr_out_q;  // memory write issued, write done not yet seen
  reg  [TRK_DEPTH-1:0] wr_poison_q;  // the write is poisoned
  reg  [TRK_DEPTH-1:0] comp_wait_q;  // COMP_ACK awaited
  reg  [TRK_DEPTH-1:0] snp_wait_q;  // snoop answers awaited (snp_done_i not yet seen)
  reg  [TRK_DEPTH-1:0] rsp_pend_q;  // response to send
  reg  [TRK_DEPTH-1:0] rsp_wait_q;  // ... held until snoop done and write done
  reg  [TRK_DEPTH-1:0] rsp_sel_q;  // response selected, not yet in the rsp_* register
  reg  [TRK_DEPTH-1:0] spec_live_q;  // speculative read issued or queued, no action used it
  reg  [TRK_DEPTH-1:0] set_wait_q;  // full set: waits for a way-free event of its set
  reg  [TRK_DEPTH-1:0] vic_wait_q;  // full set: waits for a victim entry to free
  reg  [TRK_DEPTH-1:0] at_wait_q;  // ATOMIC: the atomic unit's done awaited
  reg  [TRK_DEPTH-1:0] mem_err_q;  // memory timeout before the action: answer RSPH_ERR
  reg  [TRK_DEPTH-1:0] mem_tmo_q;  // memory timeout reported: later read or write dones are late
  reg  [TRK_DEPTH-1:0] snp_err_q;  // snoop timeout: RSPH_ERR once the snoops are done
  reg  [TRK_DEPTH-1:0] mem_src_q;  // the action's data to the requester comes from memory
  reg  [TRK_DEPTH-1:0] fwd_q;  // the action forwarded the request to an owner
  reg  [TRK_DEPTH-1:0] dlv_q;  // a line of the entry has been committed (no timeout drops it)
  reg  [TRK_DEPTH-1:0] sent_q;  // a DATA of the entry has been on its requester's DAT link
  reg  [TRK_DEPTH-1:0] again_q;  // recall step: look up again when done instead of freeing
  reg  [TRK_DEPTH-1:0] again_go_q;  // ... done now: relook in the next cycle
  reg  [TRK_DEPTH-1:0] rmv_req_q;  // repair step due: the requester leaves the directory
  reg  [TRK_DEPTH-1:0] rmv_fwd_q;  // repair step due: the silent forward target leaves it
  reg  [TRK_DEPTH-1:0] rmv_go_q;  // ... done now: the next repair step's relook in the next cycle
  reg  [TRK_DEPTH-1:0] rmv_step_q;  // the entry is a repair step (RmvI / RmvS lookup)
  wire [TRK_DEPTH-1:0] atomic_q;  // request field: the request is an ATOMIC
  wire [TRK_DEPTH-1:0] nodata_q;  // request field: GetS, GetM, GetV, PutS or PutE
  wire [TRK_DEPTH-1:0] get_q;  // request field: GetS or GetM (a row may record the requester)

  reg  [TRK_DEPTH-1:0] valid_d;
  reg  [TRK_DEPTH-1:0] tail_d;
  reg  [TRK_DEPTH-1:0] has_next_d;
  reg  [TRK_DEPTH-1:0] wake_d;
  reg  [TRK_DEPTH-1:0] act_done_d;
  reg  [TRK_DEPTH-1:0] rd_need_d;
  reg  [TRK_DEPTH-1:0] rd_out_d;
  reg  [TRK_DEPTH-1:0] wr_need_d;
  reg  [TRK_DEPTH-1:0] wr_out_d;
  reg  [TRK_DEPTH-1:0] wr_poison_d;
  reg  [TRK_DEPTH-1:0] comp_wait_d;
  reg  [TRK_DEPTH-1:0] snp_wait_d;
  reg  [TRK_DEPTH-1:0] rsp_pend_d;
  reg  [TRK_DEPTH-1:0] rsp_wait_d;
  reg  [TRK_DEPTH-1:0] rsp_sel_d;
  reg  [TRK_DEPTH-1:0] spec_live_d;
  reg  [TRK_DEPTH-1:0] set_wait_d;
  reg  [TRK_DEPTH-1:0] vic_wait_d;
  reg  [TRK_DEPTH-1:0] at_wait_d;
  reg  [TRK_DEPTH-1:0] mem_err_d;
  reg  [TRK_DEPTH-1:0] mem_tmo_d;
  reg  [TRK_DEPTH-1:0] snp_err_d;
  reg  [TRK_DEPTH-1:0] mem_src_d;
  reg  [TRK_DEPTH-1:0] fwd_d;
  reg  [TRK_DEPTH-1:0] dlv_d;
  reg  [TRK_DEPTH-1:0] sent_d;
  reg  [TRK_DEPTH-1:0] again_d;
  reg  [TRK_DEPTH-1:0] again_go_d;
  reg  [TRK_DEPTH-1:0] rmv_req_d;
  reg  [TRK_DEPTH-1:0] rmv_fwd_d;
  reg  [TRK_DEPTH-1:0] rmv_go_d;
  reg  [TRK_DEPTH-1:0] rmv_step_d;
  wire [TRK_DEPTH-1:0] set_match;  // entry's line is in the set act_set_i
  wire [TRK_DEPTH-1:0] set_wake;
  wire [TRK_DEPTH-1:0] vic_wake;
  reg  [TRK_DEPTH-1:0] set_woke_q;  // woken by a set event, its next action not yet seen
  reg  [TRK_DEPTH-1:0] set_woke_d;
  reg  [TRK_DEPTH-1:0] vic_woke_q;  // woken for a victim entry, its next action not yet seen
  reg  [TRK_DEPTH-1:0] vic_woke_d;

  reg  [TRK_DEPTH-1:0] complete_q;  // complete: frees this cycle
  reg  [TRK_DEPTH-1:0] complete_d;
  wire [TRK_DEPTH-1:0] ent_complete;
  wire [TRK_DEPTH-1:0] wake_set;

  assign ent_wr_poison_o = wr_poison_q;

  assign ent_complete    = complete_q;

  // Action, per entry
  wire [TRK_DEPTH-1:0] act_full_vec;  // full set: no row applied
  wire [TRK_DEPTH-1:0] act_relook_vec;  // ... repeat the lookup at once
  wire [TRK_DEPTH-1:0] act_setw_vec;  // ... wait for a way-free event of the set
  wire [TRK_DEPTH-1:0] act_vicw_vec;  // ... wait for a victim entry to free
  wire [TRK_DEPTH-1:0] act_rd_vec;  // a read is still needed
  wire [TRK_DEPTH-1:0] act_wr_vec;  // a write is needed
  wire [TRK_DEPTH-1:0] act_comp_vec;  // COMP_ACK awaited
  wire [TRK_DEPTH-1:0] act_rsp_vec;  // a response to send
  wire [TRK_DEPTH-1:0] act_rsp_wait_vec;  // ... after the snoop answers and the write
  wire [TRK_DEPTH-1:0] act_snp_vec;  // snoop answers awaited
  wire [TRK_DEPTH-1:0] act_at_vec;  // atomic done awaited
  wire [TRK_DEPTH-1:0] act_again_vec;  // recall step: relook when done
  wire [TRK_DEPTH-1:0] act_mem_err;  // the action's DATA is the timed-out speculative read's
  wire [TRK_DEPTH-1:0] act_err_ent;  // the entry's answer is RSPH_ERR (timeout, isolation)
  wire [TRK_DEPTH-1:0] act_err_vec;  // the action's response is written RSPH_ERR

  // A memory timeout before the action fails only an answer that needs that read's line: DATA
  // from memory without a new read (act_mem_rd_i: the lookup had no speculative read, as after
  // a full-set wait, and the line comes from the new read). GRANT (GM6) and DATA from an owner
  // need no memory line and are sent as the row gives them. A timeout in the action's own
  // cycle counts as before it (mem_apply needs act_done_q; direct transfer drops the line).
  assign act_mem_err = (mem_err_q | tmo_mem_vec_i) & {TRK_DEPTH{act_rsp_mem & ~act_mem_rd_i}};
  assign act_err_ent = act_mem_err | iso_i;
  assign act_full_vec = act_vec_i & {TRK_DEPTH{act_sf_full_i}};
  assign act_relook_vec = act_full_vec & {TRK_DEPTH{act_wait_i == WAIT_NOW}};
  assign act_setw_vec = act_full_vec & {TRK_DEPTH{act_wait_i == WAIT_SET}};
  assign act_vicw_vec = act_full_vec & {TRK_DEPTH{act_wait_i == WAIT_VIC}};
  assign act_rd_vec = act_vec_i & {TRK_DEPTH{act_ok & act_mem_rd_i}};
  assign act_wr_vec = act_vec_i & {TRK_DEPTH{act_ok & act_mem_wr_i}};
  // A repair step's action answers no one (its RSPK_ERR of a directory error included) and
  // records no COMP_ACK or atomic wait.
  assign act_comp_vec = act_vec_i & {TRK_DEPTH{act_ok & act_expect_comp_i}} & ~act_err_ent &
                        ~rmv_step_q;
  // DATA (memory or owner) to an isolated requester is discarded by direct transfer: the
  // tracker answers RSPH_ERR in its place.
  assign act_rsp_vec      = act_vec_i & ~rmv_step_q & ({TRK_DEPTH{act_rsp_any}} |
                                                       act_mem_err |
                                                       ({TRK_DEPTH{act_rsp_data}} & iso_i));
  // An RSPH_ERR with a write (the poisoned data of a directory error) is held like a PUT_ACK:
  // the client reuses the write-data slot once answered.
  assign act_rsp_wait_vec = act_vec_i & ~rmv_step_q &
                            {TRK_DEPTH{(act_rsp_ack | (act_ok & act_rsp_err)) &
                                       (act_mem_wr_i | act_snp)}};
  assign act_snp_vec = act_vec_i & {TRK_DEPTH{act_snp}};
  // The action's answer is RSPH_ERR: its own RSPK_ERR (an illegal request, an uncorrectable
  // lookup, a directory error) or an answer that the timeout or the isolation fails.
  assign act_err_vec = act_rsp_vec & (act_err_ent | {TRK_DEPTH{act_rsp_err}});
  // The atomic unit's done comes only with a line: not for an action answered RSPK_ERR (a
  // directory error: act_ok is 1 for it, as its poisoned write must be recorded), nor for
  // memory data after a memory timeout (act_mem_err: the late line is dropped).
  assign act_at_vec = act_vec_i & {TRK_DEPTH{act_ok & ~act_rsp_err}} & atomic_q & ~act_mem_err &
                      ~rmv_step_q;
  assign act_again_vec = act_vec_i & {TRK_DEPTH{act_ok & act_again_i}};

  // T2: a chain head that reads memory has its speculative read either loaded into the
  // mr_* register now (outstanding) or left to the read selector (needed).
  wire                 t2_head_rd;
  wire [TRK_DEPTH-1:0] t2_rd_out_vec;
  wire [TRK_DEPTH-1:0] t2_rd_need_vec;

  assign t2_head_rd     = ~t2_hazard_i & t2_rd_i;
  assign t2_rd_out_vec  = t2_vec_i & {TRK_DEPTH{t2_head_rd & t2_spec_ld_i}};
  assign t2_rd_need_vec = t2_vec_i & {TRK_DEPTH{t2_head_rd & ~t2_spec_ld_i}};

  // -------------------------------------------------------------------------
  // Error completion and isolation (doc/units/tracker.rst)
  // -------------------------------------------------------------------------
  // A timeout fails only an answer that needs what timed out. Memory timeout after the
  // action: DATA from memory that will not come is replaced by a new RSPH_ERR, and a PUT_ACK
  // or COMP held for the write (rsp_wait) is released at once as RSPH_ERR; before the action:
  // act_mem_err (above). The entry stays until its late read or write done. Snoop timeout:
  // applied once the snoop unit has counted the missing answers (snp_done_i): a requester that
  // waits for a forwarded line gets a new RSPH_ERR, and a PUT_ACK or COMP held for the snoops
  // becomes RSPH_ERR. A GRANT (GM6: a speculative read it does not use, invalidations whose
  // missing Inv-Acks the snoop unit relays as given) is never held and is sent as it is, still
  // pending or not. With a new or replaced RSPH_ERR no COMP_ACK is awaited any more. A line
  // already committed (dlv: taken by its destination or a forwarded line decided, which no
  // timeout drops; a later timeout is another target's missing Inv-Ack, counted as given) is
  // not lost: no RSPH_ERR follows its DATA, the COMP_ACK is still awaited. An ATOMIC's done
  // wait ends only with a lost line: a snoop timeout of an action with invalidations only
  // still gives the unit its line.
  wire [TRK_DEPTH-1:0] mem_apply;  // memory timeout of an entry whose action is done
  wire [TRK_DEPTH-1:0] snp_due;  // snoop timeout recorded
  wire [TRK_DEPTH-1:0] snp_apply;  // ... and the entry's snoops are done
  wire [TRK_DEPTH-1:0] err_apply;
  wire [TRK_DEPTH-1:0] err_lost;  // the entry's line will not come (dropped by the timeout)
  wire [TRK_DEPTH-1:0] err_owed;  // ... and the requester waits for it
  wire [TRK_DEPTH-1:0] dlv_now;  // a line of the entry is (or has been) committed
  wire [TRK_DEPTH-1:0] sent_now;  // a DATA of the entry is (or has been) on the link
  wire [TRK_DEPTH-1:0] err_new;  // a new RSPH_ERR to send
  wire [TRK_DEPTH-1:0] err_rep;  // a pending response replaced by RSPH_ERR
  wire [TRK_DEPTH-1:0] err_told;  // the requester gets RSPH_ERR: no COMP_ACK follows
  wire [TRK_DEPTH-1:0] iso_close;  // isolated request not yet looked up: answered RSPH_ERR
  wire [TRK_DEPTH-1:0] iso_rsp;  // isolated requester's response still to send
  wire [TRK_DEPTH-1:0] iso_new;  // isolated requester owed a line: a new RSPH_ERR
  wire [TRK_DEPTH-1:0] rsp_err_wr;  // response fields become RSPH_ERR (error completion)
  wire [TRK_DEPTH-1:0] ans_err_set;  // ... or by the action: the requester is answered RSPH_ERR

  assign mem_apply = tmo_mem_vec_i & valid_q & act_done_q;
  assign snp_due = (snp_err_q | tmo_snp_vec_i) & valid_q;
  assign snp_apply = snp_due & (snp_done_i | ~snp_wait_q);
  assign err_apply = mem_apply | snp_apply;
  assign dlv_now = dlv_q | cmt_vec_i;
  assign err_lost = ~dlv_now & ((mem_apply & mem_src_q) | (snp_apply & fwd_q));
  assign err_owed = comp_wait_q & err_lost;
  assign sent_now = sent_q | sent_vec_i;
  // (rsp_gnt_i is only given to an entry with rsp_pend_q set.)
  assign err_new = err_owed & ~rsp_pend_q;
  // (A held response is pending: it cannot be selected while held.)
  assign err_rep = err_apply & rsp_pend_q & (rsp_wait_q | err_owed);
  assign err_told = err_rep | err_new;
  // Isolation: a request without data of an isolated requester that waits for its (re-)
  // lookup is not looked up; it is answered RSPH_ERR and frees, waking its successor.
  assign iso_close  = iso_i & nodata_q & ~rmv_step_q & valid_q & ~act_done_q &
                      (wake_q | set_wait_q | vic_wait_q);
  assign iso_rsp = iso_i & rsp_pend_q;
  // In the first cycle of isolation (its COMP_ACK wait still set) an entry whose line comes
  // from memory or an owner and whose DATA has not been on the requester's link gets
  // RSPH_ERR: direct transfer discards the port's lines not yet offered on the link (the
  // atomic unit's old-line return included). A DATA offered on the link completes there and
  // is the requester's one answer. The slot's offer is registered once (sent_vec_i) and the
  // isolation once here (iso_i), after the slot has seen it: no line is first offered after
  // the cycle of iso_i's rise at direct transfer, so sent_now holds every line that completes.
  assign iso_new = iso_i & valid_q & comp_wait_q & (mem_src_q | fwd_q) & ~sent_now & ~rsp_pend_q;
  assign rsp_err_wr = err_told | iso_close | iso_rsp | iso_new;
  assign ans_err_set = rsp_err_wr | act_err_vec;

  always @* begin
    mem_err_d = (mem_err_q | (tmo_mem_vec_i & valid_q & ~act_done_q)) & ~alloc_vec_i;
    // A read selected after the late done (a full-set re-lookup's new read) is not late.
    mem_tmo_d = ((mem_tmo_q & ~rd_gnt_i) | (tmo_mem_vec_i & valid_q)) & ~alloc_vec_i;
    snp_err_d = snp_due & ~snp_apply & ~alloc_vec_i;
  end

  // Directory repair after an error completion (doc/units/tracker.rst, Error completion):
  // a GetS or GetM whose row recorded the requester and that is answered RSPH_ERR for its
  // line (owed a line at a timeout, or the timed-out speculative read's line, act_mem_err)
  // takes the requester out of the directory again (RmvI; RmvS for a GetM from S); a Get
  // whose forwarded line did not come at a snoop timeout takes the silent target out (RmvI).
  // No other timeout answers a Get RSPH_ERR (a GRANT is sent as the row gives it).
  // Each repair is a lookup of the entry, made like a recall step: when the entry is done it
  // does not free but looks up again (rmv_go), the requester's repair first. The repair
  // steps' actions answer no one; the entry frees after the last and wakes its chain.
  wire [TRK_DEPTH-1:0] rmv_req_set;
  wire [TRK_DEPTH-1:0] rmv_fwd_set;
  wire [TRK_DEPTH-1:0] rmv_go;  // a repair step starts now
  wire [TRK_DEPTH-1:0] rmv_go_req;  // ... the requester's

  assign rmv_req_set = get_q & ~rmv_step_q & (err_owed | (act_vec_i & act_mem_err));
  assign rmv_fwd_set = nodata_q & ~rmv_step_q & snp_apply & fwd_q & ~dlv_now;
  assign rmv_go      = rmv_go_q;
  assign rmv_go_req  = rmv_go_q & rmv_req_q;

  always @* begin
    rmv_req_d  = (rmv_req_q | rmv_req_set) & ~rmv_go_req & ~alloc_vec_i;
    rmv_fwd_d  = (rmv_fwd_q | rmv_fwd_set) & ~(rmv_go & ~rmv_req_q) & ~alloc_vec_i;
    rmv_step_d = (rmv_step_q | rmv_go) & ~alloc_vec_i;
  end

  // -------------------------------------------------------------------------
  // Flag updates
  // -------------------------------------------------------------------------
  // Allocation: valid, the new tail of its line, nothing else set.
  always @* begin
    valid_d = (valid_q & ~ent_complete) | alloc_vec_i;
  end

  // Chain links: the tail found in a successor's T2 stops being the tail and gets a next.
  always @* begin
    tail_d     = (tail_q & ~t2_tail_vec_i) | alloc_vec_i;
    has_next_d = (has_next_q | t2_tail_vec_i) & ~alloc_vec_i;
  end

  // Full-set waits: one waiter per event, the oldest (oldest age class, lowest index). A set
  // event is an action that empties a way of the set, or the pass-on of a woken set waiter:
  // its next action that is not a WAIT_SET or WAIT_NOW wait (it took the way, or it waits for
  // a victim entry now), so that the set's other waiters are never left without an event. The
  // entry that records WAIT_SET in the event's cycle is a candidate too, so no event is missed
  // (events of the two previous actions are the engine's: it answers WAIT_NOW). Victim waiters
  // are woken one at a time while a victim entry is free and no entry woken for one is still
  // between its wake and its action. A waiter whose dropped speculative read is still queued or
  // outstanding cannot look up before that read's done: a set event wakes such a waiter only
  // when no other waiter of the set can look up now, and the victim wake skips it.
  wire [TRK_DEPTH-1:0] act_pass_vec;  // the action ends a woken entry's turn
  wire                 set_pass;
  wire                 set_evt;
  wire                 vic_go;
  wire [TRK_DEPTH-1:0] set_cand;
  wire [TRK_DEPTH-1:0] set_cand_now;  // ... that can look up at once
  wire [TRK_DEPTH-1:0] set_pick;
  wire [TRK_DEPTH-1:0] rd_busy;  // a read is queued or outstanding
  wire [TRK_DEPTH-1:0] set_old;
  wire [TRK_DEPTH-1:0] vic_cand;
  wire [TRK_DEPTH-1:0] vic_old;
  // Prefix-OR outputs of the lowest-set selects; only the one-hot outputs are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_DEPTH-1:0] set_above;
  wire [TRK_DEPTH-1:0] vic_above;
  /* verilator lint_on UNUSEDSIGNAL */

  assign act_pass_vec = act_vec_i & ~act_relook_vec;
  assign set_pass     = |(act_pass_vec & set_woke_q & ~act_setw_vec);
  assign set_evt      = act_set_free_i | set_pass;
  assign set_cand     = (set_wait_q | act_setw_vec) & set_match & {TRK_DEPTH{set_evt}};
  assign rd_busy      = rd_need_q | rd_out_q;
  assign set_cand_now = set_cand & ~rd_busy;
  assign set_pick     = (|set_cand_now) ? set_cand_now : set_cand;
  assign vic_go       = vic_room1_i & ~|vic_woke_q;
  // (A victim entry's EVICT never allocates a way, so only request entries wait.)
  assign vic_cand     = vic_wait_q & ~rd_busy & ~VIC_MASK & {TRK_DEPTH{vic_go}};

  ehn_trk_old #(
    .DEPTH(TRK_DEPTH),
    .CLS_W(CLS_W)
  ) u_set_old (
    .req_i (set_pick),
    .cls_i (age_cls_i),
    .elig_o(set_old)
  );

  ehn_first_one #(
    .N(TRK_DEPTH)
  ) u_set_first (
    .vec_i  (set_old),
    .first_o(set_wake),
    .above_o(set_above)
  );

  ehn_trk_old #(
    .DEPTH(TRK_DEPTH),
    .CLS_W(CLS_W)
  ) u_vic_old (
    .req_i (vic_cand),
    .cls_i (age_cls_i),
    .elig_o(vic_old)
  );

  ehn_first_one #(
    .N(TRK_DEPTH)
  ) u_vic_first (
    .vec_i  (vic_old),
    .first_o(vic_wake),
    .above_o(vic_above)
  );

  always @* begin
    set_wait_d = (set_wait_q | act_setw_vec) & ~set_wake & ~iso_close & ~alloc_vec_i;
    vic_wait_d = (vic_wait_q | act_vicw_vec) & ~vic_wake & ~iso_close & ~alloc_vec_i;
    set_woke_d = ((set_woke_q & ~act_pass_vec) | set_wake) & ~iso_close & ~alloc_vec_i;
    vic_woke_d = ((vic_woke_q & ~act_pass_vec) | vic_wake) & ~iso_close & ~alloc_vec_i;
  end

  // Wake: set by a freeing predecessor or a full-set wait's event, cleared when the wake
  // selector takes the entry or isolation closes it.
  always @* begin
    wake_d = ((wake_q & ~wake_gnt_i) | wake_set | act_relook_vec | set_wake | vic_wake |
              again_go_q | rmv_go_q) & ~iso_close & ~alloc_vec_i;
  end

  always @* begin
    act_done_d = (act_done_q | (act_vec_i & ~act_full_vec) | iso_close) & ~again_go_q &
                 ~rmv_go_q & ~alloc_vec_i;
  end

  // Reads: needed (T2 without the mr_* register, or the action) until selected, then
  // outstanding until read done.
  always @* begin
    rd_need_d = ((rd_need_q & ~rd_gnt_i) | t2_rd_need_vec | act_rd_vec) & ~alloc_vec_i;
    rd_out_d  = ((rd_out_q & ~rd_done_vec_i) | rd_gnt_i | t2_rd_out_vec) & ~alloc_vec_i;
  end

  // Speculative read of a chain head: set in T2; any action decides its data (route or drop)
  // and clears it. A full-set action drops it; the re-lookup asks for a new read.
  always @* begin
    spec_live_d = ((spec_live_q & ~act_vec_i) | t2_rd_out_vec | t2_rd_need_vec) & ~alloc_vec_i;
  end

  // Writes: needed until selected, then outstanding until write done.
  always @* begin
    wr_need_d   = ((wr_need_q & ~wr_gnt_i) | act_wr_vec) & ~alloc_vec_i;
    wr_out_d    = ((wr_out_q & ~mw_done_vec_i) | wr_gnt_i) & ~alloc_vec_i;
    wr_poison_d = (wr_poison_q | (act_wr_vec & {TRK_DEPTH{act_wr_poison_i}})) & ~alloc_vec_i;
  end

  // Completion: a COMP_ACK in the same cycle as the action that expects it still counts. An
  // RSPH_ERR to the requester, or its isolation, ends the wait as if it had arrived.
  always @* begin
    comp_wait_d = (comp_wait_q | act_comp_vec) & ~comp_vec_i & ~err_told & ~iso_i & ~alloc_vec_i;
  end

  // Atomic done: awaited from an ATOMIC's action; an error completion ends the wait only when
  // it drops the entry's line (err_lost): a committed line, or the memory line of an action
  // with invalidations only at a snoop timeout, still reaches the unit, whose done comes.
  always @* begin
    at_wait_d = (at_wait_q | act_at_vec) & ~at_done_vec_i & ~err_lost & ~alloc_vec_i;
  end

  // What the action recorded about the requester's data.
  always @* begin
    mem_src_d = (mem_src_q | (act_vec_i & {TRK_DEPTH{act_ok & (act_data_src_i == DSRC_MEM)}})) &
                ~alloc_vec_i;
    fwd_d = (fwd_q | (act_vec_i & {TRK_DEPTH{act_fwd}})) & ~alloc_vec_i;
    dlv_d = (dlv_q | (cmt_vec_i & valid_q)) & ~alloc_vec_i;
    sent_d = (sent_q | (sent_vec_i & valid_q)) & ~alloc_vec_i;
  end

  // Snoop wait: set by an action with a forward or invalidations, cleared by snp_done_i. The
  // snoop unit answers at least one cycle after the action (its snoop queues register the
  // action), so a done never meets the action that sets the wait.
  always @* begin
    snp_wait_d = (snp_wait_q | act_snp_vec) & ~snp_done_i & ~alloc_vec_i;
  end

  // Responses: pending until selected, then selected until the rsp_* register has copied the
  // payload. A PUT_ACK or COMP is held (rsp_wait) until the snoop wait and the write are both
  // done. The write cannot be requested before the snoop wait clears, so with a write the
  // hold ends at mw_done_vec_i; without one it ends at snp_done_i (wr_need_q is still set
  // in the snp_done_i cycle when there is a write). GRANT is never held. A memory timeout
  // ends the hold: its RSPH_ERR does not wait for the write that timed out.
  always @* begin
    rsp_pend_d = ((rsp_pend_q & ~rsp_gnt_i) | act_rsp_vec | err_new | iso_close | iso_new) &
                 ~alloc_vec_i;
    rsp_wait_d = (rsp_wait_q | act_rsp_wait_vec) & ~mw_done_vec_i &
                 ~(snp_done_i & ~wr_need_q) & ~mem_apply & ~alloc_vec_i;
    rsp_sel_d = ((rsp_sel_q & ~rsp_load_vec_i) | rsp_gnt_i) & ~alloc_vec_i;
  end

  // Completion, registered: complete_q in cycle t+1 is the AND of the flags as they are in
  // t+1, formed here from their next values. A selection moves a flag from needed to
  // outstanding (read, write) or pending to selected (response) and does not change the
  // AND, so the grants are left out of it and complete_d does not wait for the selectors.
  reg [TRK_DEPTH-1:0] rd_busy_d;
  reg [TRK_DEPTH-1:0] wr_busy_d;
  reg [TRK_DEPTH-1:0] rsp_busy_d;
  reg [TRK_DEPTH-1:0] idle_d;  // every completion condition holds in the next cycle

  always @* begin
    rd_busy_d  = rd_need_q | (rd_out_q & ~rd_done_vec_i) | t2_rd_need_vec | t2_rd_out_vec |
                 act_rd_vec;
    wr_busy_d = wr_need_q | (wr_out_q & ~mw_done_vec_i) | act_wr_vec;
    rsp_busy_d = rsp_pend_q | (rsp_sel_q & ~rsp_load_vec_i) | act_rsp_vec | err_new | iso_close |
                 iso_new;
    idle_d = valid_d & act_done_d & ~rd_busy_d & ~wr_busy_d & ~comp_wait_d & ~snp_wait_d &
             ~rsp_busy_d & ~at_wait_d & ~alloc_vec_i;
    // Recovery recall (doc/units/tracker.rst, Recovery recall): an entry with a recall step
    // pending does not free when done; it looks up again one cycle later.
    again_d = (again_q | act_again_vec) & ~again_go_q & ~alloc_vec_i;
    again_go_d = idle_d & again_d;
    // Directory repair (Error completion): a step still due makes the entry look up again.
    rmv_go_d = idle_d & ~again_d & (rmv_req_d | rmv_fwd_d);
    complete_d = idle_d & ~again_d & ~rmv_req_d & ~rmv_fwd_d;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q  <= {TRK_DEPTH{1'b0}};
      valid_q     <= {TRK_DEPTH{1'b0}};
      tail_q      <= {TRK_DEPTH{1'b0}};
      has_next_q  <= {TRK_DEPTH{1'b0}};
      wake_q      <= {TRK_DEPTH{1'b0}};
      act_done_q  <= {TRK_DEPTH{1'b0}};
      rd_need_q   <= {TRK_DEPTH{1'b0}};
      rd_out_q    <= {TRK_DEPTH{1'b0}};
      wr_need_q   <= {TRK_DEPTH{1'b0}};
      wr_out_q    <= {TRK_DEPTH{1'b0}};
      wr_poison_q <= {TRK_DEPTH{1'b0}};
      comp_wait_q <= {TRK_DEPTH{1'b0}};
      snp_wait_q  <= {TRK_DEPTH{1'b0}};
      rsp_pend_q  <= {TRK_DEPTH{1'b0}};
      rsp_wait_q  <= {TRK_DEPTH{1'b0}};
      rsp_sel_q   <= {TRK_DEPTH{1'b0}};
      spec_live_q <= {TRK_DEPTH{1'b0}};
      set_wait_q  <= {TRK_DEPTH{1'b0}};
      vic_wait_q  <= {TRK_DEPTH{1'b0}};
      set_woke_q  <= {TRK_DEPTH{1'b0}};
      vic_woke_q  <= {TRK_DEPTH{1'b0}};
      at_wait_q   <= {TRK_DEPTH{1'b0}};
      mem_err_q   <= {TRK_DEPTH{1'b0}};
      mem_tmo_q   <= {TRK_DEPTH{1'b0}};
      snp_err_q   <= {TRK_DEPTH{1'b0}};
      mem_src_q   <= {TRK_DEPTH{1'b0}};
      fwd_q       <= {TRK_DEPTH{1'b0}};
      dlv_q       <= {TRK_DEPTH{1'b0}};
      sent_q      <= {TRK_DEPTH{1'b0}};
      again_q     <= {TRK_DEPTH{1'b0}};
      again_go_q  <= {TRK_DEPTH{1'b0}};
      rmv_req_q   <= {TRK_DEPTH{1'b0}};
      rmv_fwd_q   <= {TRK_DEPTH{1'b0}};
      rmv_go_q    <= {TRK_DEPTH{1'b0}};
      rmv_step_q  <= {TRK_DEPTH{1'b0}};
    end else begin
      complete_q  <= complete_d;
      valid_q     <= valid_d;
      tail_q      <= tail_d;
      has_next_q  <= has_next_d;
      wake_q      <= wake_d;
      act_done_q  <= act_done_d;
      rd_need_q   <= rd_need_d;
      rd_out_q    <= rd_out_d;
      wr_need_q   <= wr_need_d;
      wr_out_q    <= wr_out_d;
      wr_poison_q <= wr_poison_d;
      comp_wait_q <= comp_wait_d;
      snp_wait_q  <= snp_wait_d;
      rsp_pend_q  <= rsp_pend_d;
      rsp_wait_q  <= rsp_wait_d;
      rsp_sel_q   <= rsp_sel_d;
      spec_live_q <= spec_live_d;
      set_wait_q  <= set_wait_d;
      vic_wait_q  <= vic_wait_d;
      set_woke_q  <= set_woke_d;
      vic_woke_q  <= vic_woke_d;
      at_wait_q   <= at_wait_d;
      mem_err_q   <= mem_err_d;
      mem_tmo_q   <= mem_tmo_d;
      snp_err_q   <= snp_err_d;
      mem_src_q   <= mem_src_d;
      fwd_q       <= fwd_d;
      dlv_q       <= dlv_d;
      sent_q      <= sent_d;
      again_q     <= again_d;
      again_go_q  <= again_go_d;
      rmv_req_q   <= rmv_req_d;
      rmv_fwd_q   <= rmv_fwd_d;
      rmv_go_q    <= rmv_go_d;
      rmv_step_q  <= rmv_step_d;
    end
  end

  // -------------------------------------------------------------------------
  // Timeout events to the safety manager (registered)
  // -------------------------------------------------------------------------
  // Request timer: allocation to free. Memory timer: each AR or AW issued (re)starts it; a
  // write done stops it when no other access of the entry is outstanding after it. A read's
  // timer is stopped by direct transfer once the read's line is complete there (before its
  // read done), so no read done stops it here.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_req_start_o <= {TRK_DEPTH{1'b0}};
      tmo_req_stop_o  <= {TRK_DEPTH{1'b0}};
      tmo_mem_start_o <= {TRK_DEPTH{1'b0}};
      tmo_mem_stop_o  <= {TRK_DEPTH{1'b0}};
      flt_late_mem_o  <= {TRK_DEPTH{1'b0}};
    end else begin
      tmo_req_start_o <= alloc_vec_i;
      tmo_req_stop_o  <= ent_complete;
      tmo_mem_start_o <= mem_hs_vec_i;
      tmo_mem_stop_o  <= mw_done_vec_i & ~rd_out_d & ~wr_out_d;
      flt_late_mem_o  <= (rd_done_vec_i | mw_done_vec_i) & mem_tmo_q;
    end
  end

  // -------------------------------------------------------------------------
  // Requester answered RSPH_ERR (to the snoop unit: the entry's later relays are dropped)
  // -------------------------------------------------------------------------
  // ans_err_set is the one term that writes RSPH_ERR into the response fields, whatever
  // made the answer RSPH_ERR: the action's own RSPK_ERR, a memory timeout before the action
  // (act_mem_err), an error completion after it (err_new, err_rep: memory or snoop timeout)
  // and the isolation (iso_close, iso_rsp, iso_new, an action's answer to an isolated
  // requester). The flag is set with the write and kept until the entry is allocated again.
  // An answer already on its way (a DATA committed or offered, a GRANT selected) stays the
  // answer, and the flag stays clear.
  // Timing against the relays, decision in cycle t: ans_err_q (kill_i) is high from t+1.
  // A relay whose S1 cycle is t or earlier is sent; S1 always moves to S2 in its own cycle
  // and S2 always leaves in the next (a sent relay holds a relay credit: its queue has room),
  // so it is written into the port's relay queue in t+1 at the latest. The RSPH_ERR reaches
  // the head of the port's tracker response queue in t+3 at the earliest: a response pending
  // and granted by the response selector in t itself (err_rep, iso_rsp) is in the select
  // stage in t+1, where rsp_* loads the fields written in t, valid in t+2, written into the
  // queue in t+2 and at its head in t+3; a response made pending in t (err_new, the action's
  // answer, iso_close, iso_new) or released from its hold in t is granted in t+1 at the
  // earliest and at the head in t+4. So every relay that is sent is in the relay queue at
  // least one cycle before its entry's RSPH_ERR reaches the head (two for a new response).
  reg [TRK_DEPTH-1:0] ans_err_q;
  reg [TRK_DEPTH-1:0] ans_err_d;

  always @* begin
    ans_err_d = (ans_err_q | ans_err_set) & ~alloc_vec_i;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ans_err_q <= {TRK_DEPTH{1'b0}};
    end else begin
      ans_err_q <= ans_err_d;
    end
  end

  assign ent_ans_err_o   = ans_err_q;
  assign ent_valid_o     = valid_q;
  assign ent_free_o      = ent_complete;
  assign ent_tail_o      = tail_q;
  assign ent_spec_live_o = spec_live_q;
  assign ent_atomic_o    = atomic_q;
  // A woken entry looks up again only once no memory read of it is needed or outstanding (a
  // full-set action dropped its speculative read; the re-lookup may ask for a new one). An
  // isolated request without data is closed instead (iso_close).
  assign wake_req_o      = wake_q & ~rd_need_q & ~rd_out_q & ~(iso_i & nodata_q & ~rmv_step_q);
  assign rd_req_o        = rd_need_q;
  // A write waits for the snoop answers (a PutV's owner line is written first by the snoop
  // path); one AND in front of the write selector, as the response selector has.
  assign wr_req_o        = wr_need_q & ~snp_wait_q;
  assign rsp_req_o       = rsp_pend_q & ~rsp_wait_q;

  // -------------------------------------------------------------------------
  // Entry fields (datapath: written with an enable, no reset)
  // -------------------------------------------------------------------------
  wire [      TRK_DEPTH-1:0] wake_src;
  wire [TRK_DEPTH*TRK_W-1:0] ent_next;  // next pointer of every entry
  wire                       in_atomic;
  wire                       in_nodata;
  wire                       in_get;

  // A freeing entry with a successor wakes it.
  assign wake_src = ent_complete & has_next_q;
  assign in_atomic = (in_opcode_i == REQ_ATOMIC);
  assign in_get = (in_opcode_i == REQ_GETS) | (in_opcode_i == REQ_GETM);
  assign in_nodata = (in_opcode_i == REQ_GETS) | (in_opcode_i == REQ_GETM) |
                     (in_opcode_i == REQ_GETV) | (in_opcode_i == REQ_PUTS) |
                     (in_opcode_i == REQ_PUTE);

  genvar ent_g;
  generate
    for (ent_g = 0; ent_g < TRK_DEPTH; ent_g = ent_g + 1) begin : g_ent
      reg  [        SRC_W-1:0] src_q;
      reg  [      CLASS_W-1:0] class_q;
      reg  [CCP_REQ_OPC_W-1:0] opcode_q;
      reg  [    CCP_TXN_W-1:0] txnid_q;
      reg  [       LINE_W-1:0] line_q;
      reg  [CCP_WD_SLOT_W-1:0] wslot_q;
      reg                      atomic_bit_q;
      reg                      nodata_bit_q;
      reg                      get_bit_q;
      reg                      getm_bit_q;
      reg                      holder_bit_q;
      reg  [   CCP_PORT_W-1:0] fwd_port_q;
      reg  [CCP_REQ_OPC_W-1:0] rmv_opc;
      reg  [    CCP_TXN_W-1:0] rmv_port;
      // Far-atomic operation and size: sent to the atomic unit at admission (op_*), kept
      // for the entry's lifetime but not read here.
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [    CCP_AOP_W-1:0] aop_q;
      reg  [  CCP_ASIZE_W-1:0] asize_q;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [        TRK_W-1:0] next_q;
      reg  [CCP_RSP_OPC_W-1:0] rsp_opc_q;
      reg  [  CCP_GRANT_W-1:0] rsp_grant_q;
      reg  [    CCP_ACK_W-1:0] rsp_ack_cnt_q;
      wire                     rsp_act_wr;

      always @(posedge clk) begin
        if (alloc_vec_i[ent_g]) begin
          src_q        <= in_src_i;
          class_q      <= in_class_i;
          line_q       <= in_line_i;
          wslot_q      <= in_wslot_i;
          aop_q        <= in_aop_i;
          asize_q      <= in_asize_i;
          atomic_bit_q <= in_atomic;
          nodata_bit_q <= in_nodata;
          get_bit_q    <= in_get;
          getm_bit_q   <= (in_opcode_i == REQ_GETM);
        end
      end

      // The action's relation H and forward target, for the repair steps.
      always @(posedge clk) begin
        if (act_vec_i[ent_g]) begin
          holder_bit_q <= act_holder_i;
        end
        if (act_vec_i[ent_g] & act_fwd) begin
          fwd_port_q <= act_fwd_port_i;
        end
      end

      // A repair step's lookup: its opcode (RmvS for a GetM from S) and, in the txnid field,
      // the port it takes out (the requester's RSPH_ERR has been sent: the txnid is free).
      always @* begin
        rmv_opc  = REQ_RMV_I;
        rmv_port = {CCP_TXN_W{1'b0}};
        if (rmv_req_q[ent_g]) begin
          rmv_port[CCP_PORT_W-1:0] = src_q[CCP_PORT_W-1:0];
          if (getm_bit_q & holder_bit_q) begin
            rmv_opc = REQ_RMV_S;
          end
        end else begin
          rmv_port[CCP_PORT_W-1:0] = fwd_port_q;
        end
      end

      always @(posedge clk) begin
        if (alloc_vec_i[ent_g]) begin
          opcode_q <= in_opcode_i;
          txnid_q  <= in_txnid_i;
        end else if (rmv_go[ent_g]) begin
          opcode_q <= rmv_opc;
          txnid_q  <= rmv_port;
        end
      end

      always @(posedge clk) begin
        if (t2_tail_vec_i[ent_g]) begin
          next_q <= t2_idx_i;
        end
      end

      // The action's response, or RSPH_ERR (grant and ack count zero) when the entry is to be
      // answered with the error response (ans_err_set, which also sets ans_err_q).
      assign rsp_act_wr = act_rsp_vec[ent_g];

      always @(posedge clk) begin
        if (rsp_act_wr | rsp_err_wr[ent_g]) begin
          if (ans_err_set[ent_g]) begin
            rsp_opc_q     <= RSPH_ERR;
            rsp_grant_q   <= {CCP_GRANT_W{1'b0}};
            rsp_ack_cnt_q <= {CCP_ACK_W{1'b0}};
          end else begin
            rsp_opc_q     <= act_rsp_opc;
            rsp_grant_q   <= act_rsp_grant_val;
            rsp_ack_cnt_q <= act_rsp_ack_val;
          end
        end
      end

      assign ent_line_o[ent_g*LINE_W+:LINE_W]                  = line_q;
      assign ent_src_o[ent_g*SRC_W+:SRC_W]                     = src_q;
      assign ent_class_o[ent_g*CLASS_W+:CLASS_W]               = class_q;
      assign ent_opcode_o[ent_g*CCP_REQ_OPC_W+:CCP_REQ_OPC_W]  = opcode_q;
      assign ent_txnid_o[ent_g*CCP_TXN_W+:CCP_TXN_W]           = txnid_q;
      assign ent_wslot_o[ent_g*CCP_WD_SLOT_W+:CCP_WD_SLOT_W]   = wslot_q;
      assign ent_rsp_opc_o[ent_g*CCP_RSP_OPC_W+:CCP_RSP_OPC_W] = rsp_opc_q;
      assign ent_rsp_grant_o[ent_g*CCP_GRANT_W+:CCP_GRANT_W]   = rsp_grant_q;
      assign ent_rsp_ack_cnt_o[ent_g*CCP_ACK_W+:CCP_ACK_W]     = rsp_ack_cnt_q;
      assign set_match[ent_g]                                  = (line_q[SET_W-1:0] == act_set_i);
      assign atomic_q[ent_g]                                   = atomic_bit_q;
      assign nodata_q[ent_g]                                   = nodata_bit_q;
      assign get_q[ent_g]                                      = get_bit_q;
      assign ent_next[ent_g*TRK_W+:TRK_W]                      = next_q;
    end
  endgenerate

  // Chain wake: one freed head's next pointer read and decoded per cycle (ehn_trk_wake).
  ehn_trk_wake #(
    .DEPTH(TRK_DEPTH)
  ) u_wake (
    .clk   (clk),
    .rst_n (rst_n),
    .src_i (wake_src),
    .next_i(ent_next),
    .busy_o(ent_wk_busy_o),
    .wake_o(wake_set)
  );

endmodule
