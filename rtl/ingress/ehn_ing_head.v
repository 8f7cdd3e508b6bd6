// ehn_ing_head: queue head of one coherent port: write-data pairing, eligibility, retirement.
// Pairing: the txnid of the port's oldest completed line is compared with the head's (a head
// that failed its parity check pairs by order) and registered when neither queue moves; a
// match makes the head eligible or retirable, a mismatch discards that line (flt_orphan_o).
// Eligible: not err, not forced out, data paired, and credited or admitted by ehn_ing_crd's
// registered flags. Retired instead (popped without a grant): ERR for an err head, RETRY for
// one without an entry, the paired line released unwritten. Recovery: a head that waits for
// its line, or a completed line with no request at all, for 3 ticks of tick_i is retired with
// ERR (a line only when its id is trusted) and tmo_o; flush_i (port cleared) retires heads
// with ERR and drops lines without an answer. A retirement is written only with room in the
// port's ingress response queue, not for the held offer and not beside a CREDIT.
// Latency: combinational in the queue-head cycle (cycle 1); pairing compare and ages are
// registered. Handshakes: head and completed-slot pops follow gnt_take_i and the retirement;
// irsp_valid_o is only raised while irsp_ready_i is high; gb_o, rty_o and tmo_o are events.

module ehn_ing_head (
  clk,
  rst_n,
  head_valid_i,
  head_txnid_i,
  head_has_data_i,
  head_is_put_i,
  head_crd_i,
  head_err_i,
  head_par_i,
  head_pop_o,
  cslot_valid_i,
  cslot_idx_i,
  cslot_id_i,
  cslot_idok_i,
  cslot_pop_o,
  slot_drop_o,
  wslot_o,
  adm_get_ok_i,
  adm_put_ok_i,
  held_i,
  gnt_take_i,
  elig_o,
  tick_i,
  flush_i,
  dat_hold_i,
  req_busy_i,
  crd_wr_i,
  irsp_ready_i,
  irsp_valid_o,
  irsp_opcode_o,
  irsp_txnid_o,
  irsp_class_o,
  rty_o,
  gb_o,
  tmo_o,
  flt_orphan_o
);

  `include "ehn_defs.vh"

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Queue head of the port's request queue
  input wire head_valid_i;
  input wire [CCP_TXN_W-1:0] head_txnid_i;
  input wire head_has_data_i;
  input wire head_is_put_i;
  input wire head_crd_i;
  input wire head_err_i;
  input wire head_par_i;  // txnid not trusted: pair by order
  output wire head_pop_o;
  // Oldest completed write-data line of the port
  input wire cslot_valid_i;
  input wire [CCP_WD_SLOT_W-1:0] cslot_idx_i;
  input wire [CCP_TXN_W-1:0] cslot_id_i;
  input wire cslot_idok_i;  // its beat 0 passed control parity
  output wire cslot_pop_o;
  output wire [CCP_WD_SLOTS-1:0] slot_drop_o;  // release a slot unwritten
  output wire [CCP_WD_SLOT_W-1:0] wslot_o;  // slot of the head's data; 0 without
  // Admission flags of the port (registered in ehn_ing_crd)
  input wire adm_get_ok_i;
  input wire adm_put_ok_i;
  // Arbiter: this head is the held offer; this head is taken now; eligibility
  input wire held_i;
  input wire gnt_take_i;
  output wire elig_o;
  // Recovery: time base, port cleared (level), a DAT beat of the port waits on its link,
  // the port's REQ link offers a request
  input wire tick_i;
  input wire flush_i;
  input wire dat_hold_i;
  input wire req_busy_i;
  // Ingress response queue of the port: a CREDIT is written this cycle; room; RETRY / ERR
  input wire crd_wr_i;
  input wire irsp_ready_i;
  output wire irsp_valid_o;
  output wire [CCP_RSP_OPC_W-1:0] irsp_opcode_o;
  output wire [CCP_TXN_W-1:0] irsp_txnid_o;
  output wire irsp_class_o;
  // Events: RETRY (class = head_is_put_i), a credited head retired without admission (its
  // entry is given back), a retirement past the bound, write data that matches no request
  output wire rty_o;
  output wire gb_o;
  output wire tmo_o;
  output wire flt_orphan_o;


  // -------------------------------------------------------------------------
  // Pairing compare, registered
  // -------------------------------------------------------------------------
  reg  hd_pair_ok_q;
  reg  hd_pair_bad_q;
  wire hd_pair_ok_d;
  wire hd_pair_bad_d;
  wire hd_both;  // a head with data and a completed line are both present
  wire hd_same;
  wire hd_still;  // neither the head nor the completed line leaves this cycle

  assign hd_both       = head_valid_i & head_has_data_i & cslot_valid_i;
  assign hd_same       = head_par_i | (cslot_id_i == head_txnid_i);
  assign hd_still      = ~head_pop_o & ~cslot_pop_o;
  assign hd_pair_ok_d  = hd_both & hd_same & hd_still;
  assign hd_pair_bad_d = hd_both & ~hd_same & hd_still;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_pair_ok_q  <= 1'b0;
      hd_pair_bad_q <= 1'b0;
    end else begin
      hd_pair_ok_q  <= hd_pair_ok_d;
      hd_pair_bad_q <= hd_pair_bad_d;
    end
  end

  // -------------------------------------------------------------------------
  // Ages of the two waits: a head for its line, a line for any request
  // -------------------------------------------------------------------------
  wire       hd_wait;
  wire       hd_cs_wait;
  wire       hd_late;
  wire       hd_cs_end;
  wire       hd_cs_late;
  wire [1:0] hd_unused_age;
  wire [1:0] hd_unused_cs_age;

  // A head waits while its line is not paired; a line waits while no request is queued or
  // offered on the link (the request may be on its way while the queue holds any).
  assign hd_wait    = head_valid_i & head_has_data_i & ~hd_pair_ok_q;
  assign hd_cs_wait = cslot_valid_i & ~head_valid_i & ~req_busy_i;
  assign hd_cs_late = hd_cs_end & hd_cs_wait;

  ehn_ing_age u_hd_age (
    .clk  (clk),
    .rst_n(rst_n),
    .clr_i(~hd_wait | head_pop_o | flush_i),
    .adv_i(tick_i & ~dat_hold_i),
    .age_o(hd_unused_age),
    .end_o(hd_late)
  );

  ehn_ing_age u_cs_age (
    .clk  (clk),
    .rst_n(rst_n),
    .clr_i(~hd_cs_wait | cslot_pop_o | flush_i),
    .adv_i(tick_i),
    .age_o(hd_unused_cs_age),
    .end_o(hd_cs_end)
  );

  // -------------------------------------------------------------------------
  // Eligibility and head retirement
  // -------------------------------------------------------------------------
  wire hd_force;  // retire with ERR without waiting for the line: cleared port or late head
  wire hd_data_ok;  // no data, its line is paired (values unchanged since the compare), forced
  wire hd_adm_ok;
  wire hd_go;  // a retirement may be written now
  wire hd_ret_err;
  wire hd_ret_rty;
  wire hd_retire;
  wire hd_line;  // the head leaves with its paired line

  assign hd_force = flush_i | hd_late;
  assign hd_data_ok = ~head_has_data_i | hd_pair_ok_q | hd_force;
  assign hd_adm_ok = head_is_put_i ? adm_put_ok_i : adm_get_ok_i;
  assign elig_o = head_valid_i & ~head_err_i & ~hd_force & hd_data_ok & (head_crd_i | hd_adm_ok);

  assign hd_go = head_valid_i & hd_data_ok & ~held_i & irsp_ready_i & ~crd_wr_i;
  assign hd_ret_err = hd_go & (head_err_i | hd_force);
  assign hd_ret_rty = hd_go & ~head_err_i & ~hd_force & ~head_crd_i & ~hd_adm_ok;
  assign hd_retire = hd_ret_err | hd_ret_rty;

  assign head_pop_o = gnt_take_i | hd_retire;
  assign hd_line = head_pop_o & head_has_data_i & hd_pair_ok_q;

  // -------------------------------------------------------------------------
  // Completed line leaving alone: mismatch, cleared port, or late line
  // -------------------------------------------------------------------------
  // The held offer's line is never taken from it (its slot is part of the held payload).
  wire hd_cs_free;  // the line may leave alone this cycle
  wire hd_cs_room;  // its ERR may be written this cycle
  wire hd_cs_ret;  // a late line is retired
  wire hd_cs_ans;  // ... with ERR to its id
  wire hd_cs_drop;

  assign hd_cs_free  = cslot_valid_i & ~hd_line & ~(held_i & head_has_data_i);
  assign hd_cs_room  = irsp_ready_i & ~crd_wr_i & ~hd_retire;
  assign hd_cs_ret   = hd_cs_free & hd_cs_late & ~flush_i & (~cslot_idok_i | hd_cs_room);
  assign hd_cs_ans   = hd_cs_ret & cslot_idok_i;
  assign hd_cs_drop  = hd_cs_free & (hd_pair_bad_q | flush_i | hd_cs_ret);

  assign cslot_pop_o = hd_line | hd_cs_drop;
  assign wslot_o     = head_has_data_i ? cslot_idx_i : {CCP_WD_SLOT_W{1'b0}};

  genvar slot;
  generate
    for (slot = 0; slot < CCP_WD_SLOTS; slot = slot + 1) begin : g_drop
      assign slot_drop_o[slot] = ((hd_retire & hd_line) | hd_cs_drop) & (cslot_idx_i == slot);
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Ingress response and events
  // -------------------------------------------------------------------------
  assign irsp_valid_o  = hd_retire | hd_cs_ans;
  assign irsp_opcode_o = (hd_retire & ~head_err_i & ~hd_force) ? RSPH_RETRY : RSPH_ERR;
  assign irsp_txnid_o  = hd_retire ? head_txnid_i : cslot_id_i;
  assign irsp_class_o  = hd_retire & head_is_put_i & ~head_err_i & ~hd_force;
  assign rty_o         = hd_ret_rty;
  assign gb_o          = hd_retire & head_crd_i;
  assign tmo_o         = (hd_ret_err & hd_late & ~flush_i) | hd_cs_ret;
  assign flt_orphan_o  = hd_pair_bad_q & ~flush_i;

endmodule
