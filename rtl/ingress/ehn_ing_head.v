// ehn_ing_head: queue head of one coherent port: write-data pairing, eligibility, retirement.
// Pairing: while the head request has data, the txnid of the port's oldest completed line is
// compared with the head's txnid and the result is registered when neither queue moves; a
// match makes the head eligible or retirable in the next cycle, a mismatch discards that line
// (it matches no request: popped, slot released, flt_orphan_o).
// Eligible for the arbiter: not err, data paired, and credited or admitted by the registered
// flags of ehn_ing_crd for its class. A head that is not eligible is retired instead (popped
// without a grant): ERR for an err head, RETRY for one without an entry, its paired line
// released unwritten; only while the port's ingress response queue has room, the head is not
// the offer held at the output register, and no CREDIT is written to the port in the cycle.
// Latency: combinational in the queue-head cycle (cycle 1); the pairing compare is registered.
// Handshakes: head and completed-slot pops follow gnt_take_i and the retirement; irsp_valid_o
// is only raised while irsp_ready_i is high.

module ehn_ing_head (
  clk,
  rst_n,
  head_valid_i,
  head_txnid_i,
  head_has_data_i,
  head_is_put_i,
  head_crd_i,
  head_err_i,
  head_pop_o,
  cslot_valid_i,
  cslot_idx_i,
  cslot_id_i,
  cslot_pop_o,
  slot_drop_o,
  wslot_o,
  adm_get_ok_i,
  adm_put_ok_i,
  held_i,
  gnt_take_i,
  elig_o,
  crd_wr_i,
  irsp_ready_i,
  irsp_valid_o,
  irsp_opcode_o,
  irsp_class_o,
  rty_o,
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
  output wire head_pop_o;
  // Oldest completed write-data line of the port
  input wire cslot_valid_i;
  input wire [CCP_WD_SLOT_W-1:0] cslot_idx_i;
  input wire [CCP_TXN_W-1:0] cslot_id_i;
  output wire cslot_pop_o;
  output wire [CCP_WD_SLOTS-1:0] slot_drop_o;  // release a slot unwritten
  output wire [CCP_WD_SLOT_W-1:0] wslot_o;  // slot of the head's data; 0 without data
  // Admission flags of the port (registered in ehn_ing_crd)
  input wire adm_get_ok_i;
  input wire adm_put_ok_i;
  // Arbiter: this head is the held offer; this head is taken now; eligibility
  input wire held_i;
  input wire gnt_take_i;
  output wire elig_o;
  // Ingress response queue of the port: a CREDIT is written this cycle; room; RETRY / ERR
  input wire crd_wr_i;
  input wire irsp_ready_i;
  output wire irsp_valid_o;
  output wire [CCP_RSP_OPC_W-1:0] irsp_opcode_o;
  output wire irsp_class_o;
  // Events: a RETRY (class = head_is_put_i), write data that matches no request
  output wire rty_o;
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
  assign hd_same       = cslot_id_i == head_txnid_i;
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
  // Eligibility and retirement
  // -------------------------------------------------------------------------
  wire hd_data_ok;  // no data, or its line is paired (values unchanged since the compare)
  wire hd_adm_ok;
  wire hd_go;  // a retirement may be written now
  wire hd_ret_err;
  wire hd_ret_rty;
  wire hd_retire;

  assign hd_data_ok  = ~head_has_data_i | hd_pair_ok_q;
  assign hd_adm_ok   = head_is_put_i ? adm_put_ok_i : adm_get_ok_i;
  assign elig_o      = head_valid_i & ~head_err_i & hd_data_ok & (head_crd_i | hd_adm_ok);

  assign hd_go       = head_valid_i & hd_data_ok & ~held_i & irsp_ready_i & ~crd_wr_i;
  assign hd_ret_err  = hd_go & head_err_i;
  assign hd_ret_rty  = hd_go & ~head_err_i & ~head_crd_i & ~hd_adm_ok;
  assign hd_retire   = hd_ret_err | hd_ret_rty;

  assign head_pop_o  = gnt_take_i | hd_retire;

  // The paired line leaves with its request (admitted or retired); a line that matches no
  // request leaves alone. Both need the pairing register, which excludes each other.
  assign cslot_pop_o = (head_pop_o & head_has_data_i) | hd_pair_bad_q;
  assign wslot_o     = head_has_data_i ? cslot_idx_i : {CCP_WD_SLOT_W{1'b0}};

  genvar slot;
  generate
    for (slot = 0; slot < CCP_WD_SLOTS; slot = slot + 1) begin : g_drop
      assign slot_drop_o[slot] = ((hd_retire & head_has_data_i) | hd_pair_bad_q) &
                                 (cslot_idx_i == slot);
    end
  endgenerate

  assign irsp_valid_o  = hd_retire;
  assign irsp_opcode_o = head_err_i ? RSPH_ERR : RSPH_RETRY;
  assign irsp_class_o  = head_is_put_i & ~head_err_i;
  assign rty_o         = hd_ret_rty;
  assign flt_orphan_o  = hd_pair_bad_q;

endmodule
