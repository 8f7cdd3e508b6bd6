// ehn_ing_crd_chk: properties of the ingress admission and credit accounting (ehn_ing_crd),
// bound to every instance (ehn_ing_bind.sv); doc/units/ingress.rst, admission, retry and
// credit.
// Checked: the entries counted for all ports never exceed REQ_ENTRIES; the pool count equals
// the sum over ports of the count above the reservation and never exceeds the pool; no counter
// wraps (a port's count never falls below zero, retried requests and credits per class stay
// within 0 to 64, unused credits per port at most CRD_OUT_MAX); the admission offer and the
// credit grant are one-hot or zero and never name one port in the same cycle (registered and
// pending); a credit grant names a port with a retried request of its class.
// Recovery: a credit is never reclaimed in a cycle in which the port uses one; a cleared port is
// never granted a credit; a grant names a live waiter; a port whose busy output is low holds
// no credit, retried request or entry to give back.
// Reserve: the entries held by the other ports, pending consumptions included, never exceed
// REQ_ENTRIES - RSV_PORT (crd_rsv_kept), and a port below its reservation with no retried
// request waiting has the admission flags of both classes set (crd_rsv_open).
// No starvation (crd_no_starve): a port below its reservation, with a retried request waiting,
// fewer than CRD_OUT_MAX unused credits and room in its ingress response queue, is granted a
// credit within 1 + the sum of the other ports' weights (a weight of 0 counted as 1) cycles
// while the weights stay unchanged: the credit arbiter takes every cycle that a port is a
// candidate, and a port passes over its turn at most once for each take of another port's
// turn (ehn_arb_fair_chk's bound), plus one cycle after its own previous grant.
// Each property is a clocked assertion of one expression (Verilator and Yosys/sby), with one
// cover point that shows its premise or limit is reached (against a vacuous proof). Checks
// start at the first rising clk that samples rst_n low (chk_rst_seen_q).

module ehn_ing_crd_chk #(
  parameter N_CCP       = 8,
  parameter REQ_ENTRIES = 128,
  parameter RSV_PORT    = 1,
  parameter SHR         = 1,
  parameter CNT_W       = 8,
  parameter TXN_CNT_W   = 7,
  parameter CRD_OUT_MAX = 4,
  parameter WEIGHT_W    = 4
) (
  input wire                         clk,
  input wire                         rst_n,
  input wire [   N_CCP*WEIGHT_W-1:0] weight_i,
  input wire [            N_CCP-1:0] room2_i,
  input wire [            N_CCP-1:0] offer_i,
  input wire [            N_CCP-1:0] offer_q,
  input wire [            N_CCP-1:0] gnt_d,
  input wire                         gnt_put_d,
  input wire [            N_CCP-1:0] gnt_q,
  input wire                         gnt_put_q,
  input wire [            N_CCP-1:0] dec_i,
  input wire [            N_CCP-1:0] inc_i,
  input wire [            N_CCP-1:0] adm_get_ok_i,
  input wire [            N_CCP-1:0] adm_put_ok_i,
  input wire [            CNT_W-1:0] shr_q,
  input wire [      N_CCP*CNT_W-1:0] cnt_all,
  input wire [N_CCP*4*TXN_CNT_W-1:0] txn_all,
  input wire [  N_CCP*TXN_CNT_W-1:0] rel_all,
  input wire [            N_CCP-1:0] rcl_all,
  input wire [            N_CCP-1:0] used_all,
  input wire [            N_CCP-1:0] clr_i,
  input wire [            N_CCP-1:0] live_get,
  input wire [            N_CCP-1:0] live_put,
  input wire [            N_CCP-1:0] busy_o
);

  localparam [TXN_CNT_W-1:0] TXN_MAX = 64;
  localparam PAD_W = 32 - CNT_W;  // counts widened to integers
  localparam TPAD_W = 32 - TXN_CNT_W;
  localparam WAIT_W = WEIGHT_W + 5;  // up to 1 + 15 * 16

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

  // Per port, as integers: entries held with the pending consumption, retried requests
  // waiting and unused credits (both classes), effective weight (0 counts as 1).
  integer                 chk_held       [0:N_CCP-1];
  integer                 chk_rty        [0:N_CCP-1];
  integer                 chk_crd        [0:N_CCP-1];
  integer                 chk_eff        [0:N_CCP-1];
  // Sums over the ports (32-bit integers: no overflow for 16 ports).
  integer                 chk_p;
  integer                 chk_sum;
  integer                 chk_sum_held;
  integer                 chk_pool;
  integer                 chk_sum_eff;
  reg                     chk_wrap;
  reg                     chk_under;
  reg                     chk_gnt_cls;
  reg                     chk_crd_over;
  reg                     chk_both_above;
  reg                     chk_crd_full;
  reg                     chk_dec_one;
  reg                     chk_two_cls;
  reg                     chk_busy_lost;
  reg     [    CNT_W-1:0] chk_cnt;
  reg     [TXN_CNT_W-1:0] chk_rty_get;
  reg     [TXN_CNT_W-1:0] chk_rty_put;
  reg     [TXN_CNT_W-1:0] chk_crd_get;
  reg     [TXN_CNT_W-1:0] chk_crd_put;

  always @* begin
    chk_sum        = 0;
    chk_sum_held   = 0;
    chk_pool       = 0;
    chk_sum_eff    = 0;
    chk_wrap       = 1'b0;
    chk_under      = 1'b0;
    chk_gnt_cls    = 1'b0;
    chk_crd_over   = 1'b0;
    chk_both_above = 1'b1;
    chk_crd_full   = 1'b0;
    chk_dec_one    = 1'b0;
    chk_two_cls    = 1'b0;
    chk_busy_lost  = 1'b0;
    for (chk_p = 0; chk_p < N_CCP; chk_p = chk_p + 1) begin
      chk_cnt = cnt_all[chk_p*CNT_W+:CNT_W];
      {chk_rty_get, chk_rty_put, chk_crd_get, chk_crd_put} =
          txn_all[chk_p*4*TXN_CNT_W+:4*TXN_CNT_W];
      chk_held[chk_p] = {{PAD_W{1'b0}}, chk_cnt} + {31'd0, inc_i[chk_p]};
      chk_rty[chk_p] = {{TPAD_W{1'b0}}, chk_rty_get} + {{TPAD_W{1'b0}}, chk_rty_put};
      chk_crd[chk_p] = {{TPAD_W{1'b0}}, chk_crd_get} + {{TPAD_W{1'b0}}, chk_crd_put};
      chk_eff[chk_p] = 1;
      if (weight_i[chk_p*WEIGHT_W+:WEIGHT_W] > 1) begin
        chk_eff[chk_p] = {{(32 - WEIGHT_W) {1'b0}}, weight_i[chk_p*WEIGHT_W+:WEIGHT_W]};
      end
      chk_sum      = chk_sum + {{PAD_W{1'b0}}, chk_cnt};
      chk_sum_held = chk_sum_held + chk_held[chk_p];
      chk_sum_eff  = chk_sum_eff + chk_eff[chk_p];
      if ({{PAD_W{1'b0}}, chk_cnt} > RSV_PORT) begin
        chk_pool = chk_pool + {{PAD_W{1'b0}}, chk_cnt} - RSV_PORT;
      end else begin
        chk_both_above = 1'b0;
      end
      if ((chk_rty_get > TXN_MAX) || (chk_rty_put > TXN_MAX) || (chk_crd_get > TXN_MAX) ||
          (chk_crd_put > TXN_MAX)) begin
        chk_wrap = 1'b1;
      end
      if (chk_crd[chk_p] > CRD_OUT_MAX) begin
        chk_crd_over = 1'b1;
      end
      if (chk_crd[chk_p] == CRD_OUT_MAX) begin
        chk_crd_full = 1'b1;
      end
      if (!busy_o[chk_p] && ((chk_rty_get | chk_rty_put | chk_crd_get | chk_crd_put |
                              rel_all[chk_p*TXN_CNT_W+:TXN_CNT_W]) != {TXN_CNT_W{1'b0}})) begin
        chk_busy_lost = 1'b1;
      end
      if (dec_i[chk_p] && !inc_i[chk_p] && (chk_cnt == {CNT_W{1'b0}})) begin
        chk_under = 1'b1;
      end
      if (dec_i[chk_p] && !inc_i[chk_p] && (chk_cnt == {{(CNT_W - 1) {1'b0}}, 1'b1})) begin
        chk_dec_one = 1'b1;
      end
      if (gnt_q[chk_p] && ((gnt_put_q && (chk_rty_put == {TXN_CNT_W{1'b0}})) ||
                           (!gnt_put_q && (chk_rty_get == {TXN_CNT_W{1'b0}})))) begin
        chk_gnt_cls = 1'b1;
      end
      if ((chk_rty_get != {TXN_CNT_W{1'b0}}) && (chk_rty_put != {TXN_CNT_W{1'b0}}) &&
          (chk_crd_get != {TXN_CNT_W{1'b0}})) begin
        chk_two_cls = 1'b1;
      end
    end
  end

  crd_total :
  assert property (@(posedge clk) chk_off || (chk_sum <= REQ_ENTRIES))
  else $error("ehn_ing_crd_chk: more entries counted than REQ_ENTRIES");
  crd_total_cov :
  cover property (@(posedge clk) !chk_off && (chk_sum == REQ_ENTRIES));

  crd_pool_sum :
  assert property (@(posedge clk) chk_off || (chk_pool == {{PAD_W{1'b0}}, shr_q}))
  else $error("ehn_ing_crd_chk: pool count differs from the ports' counts above reservation");
  crd_pool_sum_cov :
  cover property (@(posedge clk) !chk_off && chk_both_above);

  crd_pool_max :
  assert property (@(posedge clk) chk_off || ({{PAD_W{1'b0}}, shr_q} <= SHR))
  else $error("ehn_ing_crd_chk: pool count above the pool size");
  crd_pool_max_cov :
  cover property (@(posedge clk) !chk_off && ({{PAD_W{1'b0}}, shr_q} == SHR));

  crd_no_wrap :
  assert property (@(posedge clk) chk_off || !chk_wrap)
  else $error("ehn_ing_crd_chk: retried-request or credit count out of 0 to 64");
  crd_no_wrap_cov :
  cover property (@(posedge clk) !chk_off && chk_two_cls);

  crd_out_max :
  assert property (@(posedge clk) chk_off || !chk_crd_over)
  else $error("ehn_ing_crd_chk: a port holds more unused credits than CRD_OUT_MAX");
  crd_out_max_cov :
  cover property (@(posedge clk) !chk_off && chk_crd_full);

  crd_no_underflow :
  assert property (@(posedge clk) chk_off || !chk_under)
  else $error("ehn_ing_crd_chk: a port's entry count decremented at zero");
  crd_no_underflow_cov :
  cover property (@(posedge clk) !chk_off && chk_dec_one);

  crd_offer_onehot :
  assert property (@(posedge clk) chk_off || ((offer_i & (offer_i - 1'b1)) == {N_CCP{1'b0}}))
  else $error("ehn_ing_crd_chk: admission offer not one-hot");
  crd_offer_onehot_cov :
  cover property (@(posedge clk) !chk_off && (offer_i != {N_CCP{1'b0}}) &&
                  (offer_q != {N_CCP{1'b0}}) && (offer_i != offer_q));

  crd_gnt_onehot :
  assert property (@(posedge clk) chk_off || ((gnt_d & (gnt_d - 1'b1)) == {N_CCP{1'b0}}))
  else $error("ehn_ing_crd_chk: credit grant not one-hot");
  crd_gnt_onehot_cov :
  cover property (@(posedge clk) !chk_off && (gnt_d != {N_CCP{1'b0}}) &&
                  (gnt_q != {N_CCP{1'b0}}) && (gnt_d != gnt_q));

  crd_offer_gnt_apart :
  assert property (@(posedge clk) chk_off || ((offer_i & gnt_d) == {N_CCP{1'b0}}))
  else $error("ehn_ing_crd_chk: an offer and a credit for one port in one cycle");
  crd_offer_gnt_apart_cov :
  cover property (@(posedge clk) !chk_off && (offer_i != {N_CCP{1'b0}}) &&
                  (gnt_d != {N_CCP{1'b0}}));

  crd_pending_apart :
  assert property (@(posedge clk) chk_off || ((offer_q & gnt_q) == {N_CCP{1'b0}}))
  else $error("ehn_ing_crd_chk: pending offer and credit for one port");
  crd_pending_apart_cov :
  cover property (@(posedge clk) !chk_off && (offer_q != {N_CCP{1'b0}}) &&
                  (gnt_q != {N_CCP{1'b0}}));

  crd_rcl_used :
  assert property (@(posedge clk) chk_off || ((rcl_all & used_all) == {N_CCP{1'b0}}))
  else $error("ehn_ing_crd_chk: a credit reclaimed in the cycle a resend used one");

  crd_clr_no_gnt :
  assert property (@(posedge clk) chk_off || ((gnt_d & clr_i) == {N_CCP{1'b0}}))
  else $error("ehn_ing_crd_chk: a credit granted to a cleared port");

  crd_gnt_live :
  assert property (@(posedge clk) chk_off || ((gnt_d & ~(live_get | live_put)) == {N_CCP{1'b0}}))
  else $error("ehn_ing_crd_chk: a credit granted to a port that is no live waiter");

  crd_busy_status :
  assert property (@(posedge clk) chk_off || !chk_busy_lost)
  else $error("ehn_ing_crd_chk: busy low while the port holds credit state");

  crd_gnt_class :
  assert property (@(posedge clk) chk_off || !chk_gnt_cls)
  else $error("ehn_ing_crd_chk: credit granted to a port without a retried request of its class");
  crd_gnt_class_cov :
  cover property (@(posedge clk) !chk_off && (gnt_d != {N_CCP{1'b0}}) && !gnt_put_d &&
                  (gnt_q != {N_CCP{1'b0}}) && gnt_put_q);

  // Reserve and no starvation, per port.
  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      wire below = chk_held[port] < RSV_PORT;
      wire others_ok = (chk_sum_held - chk_held[port]) <= (REQ_ENTRIES - RSV_PORT);
      wire open_ok = !below || (chk_rty[port] != 0) || (adm_get_ok_i[port] && adm_put_ok_i[port]);
      // Entitled to a credit now: below reservation, a retried request waiting, room for it.
      wire entitled = below && (chk_rty[port] != 0) && (chk_crd[port] < CRD_OUT_MAX) &&
                      room2_i[port];
      wire [WAIT_W-1:0] bound = WAIT_W'(1 + chk_sum_eff - chk_eff[port]);
      reg [N_CCP*WEIGHT_W-1:0] weight_q;
      reg [WAIT_W-1:0] wait_q;  // cycles entitled and not granted, weights unchanged

      always @(posedge clk) begin
        weight_q <= weight_i;
        if (chk_off || !entitled || gnt_d[port] || (weight_i != weight_q)) begin
          wait_q <= {WAIT_W{1'b0}};
        end else if (wait_q != {WAIT_W{1'b1}}) begin
          wait_q <= wait_q + 1'b1;
        end
      end

      crd_rsv_kept :
      assert property (@(posedge clk) chk_off || others_ok)
      else $error("ehn_ing_crd_chk: other ports hold entries reserved for port %0d", port);
      crd_rsv_kept_cov :
      cover property (@(posedge clk) !chk_off &&
                      ((chk_sum_held - chk_held[port]) == (REQ_ENTRIES - RSV_PORT)));

      crd_rsv_open :
      assert property (@(posedge clk) chk_off || open_ok)
      else $error("ehn_ing_crd_chk: port %0d below its reservation not admitted", port);
      crd_rsv_open_cov :
      cover property (@(posedge clk) !chk_off && below && (chk_rty[port] == 0) &&
                      ({{PAD_W{1'b0}}, shr_q} == SHR));

      crd_no_starve :
      assert property (@(posedge clk) chk_off || (wait_q <= bound))
      else
        $error(
            "ehn_ing_crd_chk: port %0d entitled to a credit waited over %0d cycles", port, bound
        );
      crd_no_starve_cov :
      cover property (@(posedge clk) !chk_off && entitled && gnt_d[port] && (wait_q != 0));
    end
  endgenerate

endmodule
