// ehn_ing_head_chk: rules of one port's queue head (ehn_ing_head), bound to every instance
// (ehn_ing_bind.sv); doc/units/ingress.rst, pipelining, write-data pairing.
// Checked: a head is never both taken by the arbiter and retired; the held offer is never
// retired; a credited head is never retired with RETRY; a retirement is written only while the
// port's ingress response queue has room and no CREDIT is written to it; the pairing register
// never reports a match and a mismatch at once. Recovery: a head forced out (bound or clear)
// is never retried; a line is never retired by its bound while a head with data is present;
// a line's ERR is written only with room, without a head answer and without a CREDIT; the
// held offer's line never leaves the completed-slot queue.
// Each property is a clocked assertion of one expression (Verilator and Yosys/sby). Checks
// start at the first rising clk that samples rst_n low (chk_rst_seen_q).

module ehn_ing_head_chk (
  input wire clk,
  input wire rst_n,
  input wire gnt_take_i,
  input wire held_i,
  input wire head_crd_i,
  input wire crd_wr_i,
  input wire irsp_ready_i,
  input wire irsp_valid_o,
  input wire rty_o,
  input wire pair_ok_q,
  input wire pair_bad_q,
  input wire force_q,
  input wire retire,
  input wire cs_ret,
  input wire cs_ans,
  input wire head_valid_i,
  input wire has_data_i,
  input wire cslot_pop_o
);

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset.
  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  hd_take_or_retire :
  assert property (@(posedge clk) chk_off || !(gnt_take_i && irsp_valid_o))
  else $error("ehn_ing_head_chk: head taken and retired in one cycle");

  hd_held_kept :
  assert property (@(posedge clk) chk_off || !(held_i && irsp_valid_o))
  else $error("ehn_ing_head_chk: the held offer was retired");

  hd_credit_admitted :
  assert property (@(posedge clk) chk_off || !(rty_o && head_crd_i))
  else $error("ehn_ing_head_chk: a credited request was retried");

  hd_room :
  assert property (@(posedge clk) chk_off || !irsp_valid_o || (irsp_ready_i && !crd_wr_i))
  else $error("ehn_ing_head_chk: retirement written without room or beside a CREDIT");

  hd_force_err :
  assert property (@(posedge clk) chk_off || !(rty_o && force_q))
  else $error("ehn_ing_head_chk: a head forced out was answered RETRY");

  hd_cs_no_head :
  assert property (@(posedge clk) chk_off || !(cs_ret && head_valid_i && has_data_i))
  else $error("ehn_ing_head_chk: a line retired by its bound beside a head with data");

  hd_cs_room :
  assert property (@(posedge clk) chk_off || !cs_ans || (irsp_ready_i && !crd_wr_i && !retire))
  else $error("ehn_ing_head_chk: a line's ERR written without room or beside another answer");

  hd_held_line :
  assert property (@(posedge clk) chk_off || !(held_i && has_data_i && cslot_pop_o && !gnt_take_i))
  else $error("ehn_ing_head_chk: the held offer's line left the completed-slot queue");

  hd_pair_excl :
  assert property (@(posedge clk) chk_off || !(pair_ok_q && pair_bad_q))
  else $error("ehn_ing_head_chk: pairing match and mismatch at once");

endmodule
