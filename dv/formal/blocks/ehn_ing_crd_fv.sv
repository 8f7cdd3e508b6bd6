// Formal harness of the ingress admission and credit accounting (ehn_ing_crd) at edge-pair's
// sizes (2 ports, 14 request entries): the properties of ehn_ing_crd_chk (bound by
// dv/assertions/ingress/ehn_ing_bind.sv, as in simulation) under the ingress and client rules
// of doc/units/ingress.rst ("Admission, retry and credit"), written as assumptions on the
// module's inputs. Per port and cycle the ingress retires at most one head: an admission offer
// (one port per cycle, only with the admission flag of its class set), a RETRY (only with that
// flag clear), or a credited request taken or dropped (only while the client holds a credit of
// its class). A tracker free event names a port with a request in the tracker (or the I/O
// bridge). A client has at most CLIENT_TXNS transactions at the home, in the tracker, retried
// and credited: 64, its txnid space (more than REQ_ENTRIES / N_CCP, so that the ports
// together can fill every entry and the pool). Reset is held low in the first cycle; every
// other input is free, reset and the weights included.
//
// Strengthening invariants (ehn_ing_crd_fv_inv below): facts of the module's registers that
// make the properties inductive, each an assertion proved together with them by k-induction
// (blocks.sby, tasks ing_crd*): every registered flag equals the compare of the counts it is
// registered from, the module's counts equal the client's view kept here, the checkers have
// seen the first reset, and the pool use plus the pending consumptions never exceed the pool.
//
// The recovery inputs (the credit window's time base tick, the per-port clear, the give-back
// of a retired credited head, response queues never empty) are tied inactive at the instance
// below, the one place where the module's inputs are connected; the client view and the
// invariants then hold as written, and the recovery is not proved here. A property whose proof must change
// once such an input is driven is named in doc/test_plan.rst (Formal proofs of control
// blocks).

module ehn_ing_crd_fv (
  clk,
  rst_n,
  cfg_port_weight_i,
  offer_i,
  offer_put_i,
  rty_i,
  rty_put_i,
  crd_use_i,
  crd_rel_i,
  crd_put_i,
  trk_free_valid_i,
  trk_free_src_i,
  irsp_room2_i
);

  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"

  parameter N_CCP = 2;
  parameter REQ_ENTRIES = 14;

  parameter CLIENT_TXNS = 64;

  localparam TXN_W = CCP_TXN_W + 2;
  localparam [TXN_W-1:0] TXN_LIM = CLIENT_TXNS;

  input wire clk;
  input wire rst_n;
  input wire [N_CCP*PORT_WEIGHT_W-1:0] cfg_port_weight_i;
  input wire [N_CCP-1:0] offer_i;
  input wire [N_CCP-1:0] offer_put_i;  // class of the offered head (not an input of the DUT)
  input wire [N_CCP-1:0] rty_i;
  input wire [N_CCP-1:0] rty_put_i;
  input wire [N_CCP-1:0] crd_use_i;
  input wire [N_CCP-1:0] crd_rel_i;
  input wire [N_CCP-1:0] crd_put_i;
  input wire trk_free_valid_i;
  input wire [SRC_W-1:0] trk_free_src_i;
  input wire [N_CCP-1:0] irsp_room2_i;

  wire [N_CCP-1:0] adm_get_ok;
  wire [N_CCP-1:0] adm_put_ok;
  wire [N_CCP-1:0] crd_avail_get;
  wire [N_CCP-1:0] crd_avail_put;
  wire [N_CCP-1:0] crd_wr;
  wire             crd_wr_put;

  ehn_fv_reset u_reset (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ehn_ing_crd #(
    .N_CCP      (N_CCP),
    .REQ_ENTRIES(REQ_ENTRIES)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_port_weight_i(cfg_port_weight_i),
    .offer_i          (offer_i),
    .rty_i            (rty_i),
    .rty_put_i        (rty_put_i),
    .crd_use_i        (crd_use_i),
    .crd_rel_i        (crd_rel_i),
    .crd_put_i        (crd_put_i),
    .trk_free_valid_i (trk_free_valid_i),
    .trk_free_src_i   (trk_free_src_i),
    .irsp_room2_i     (irsp_room2_i),
    .irsp_empty_i     ({N_CCP{1'b0}}),
    .tick_i           (1'b0),
    .clr_i            ({N_CCP{1'b0}}),
    .gb_i             ({N_CCP{1'b0}}),
    .adm_get_ok_o     (adm_get_ok),
    .adm_put_ok_o     (adm_put_ok),
    .crd_avail_get_o  (crd_avail_get),
    .crd_avail_put_o  (crd_avail_put),
    .crd_wr_o         (crd_wr),
    .crd_wr_put_o     (crd_wr_put),
    .tmo_o            (),
    .busy_o           (),
    .idle_o           ()
  );

  // The client's view, per port: requests in the tracker, retried requests waiting for a
  // credit and credits held, per class (from the CREDIT writes, crd_wr_o).
  reg f_off;
  always @* begin
    f_off = !rst_n;
  end

  assume property (@(posedge clk) f_off || ((offer_i & (offer_i - 1'b1)) == {N_CCP{1'b0}}));

  wire [N_CCP*5*TXN_W-1:0] f_view;  // {trk, wait_get, wait_put, held_get, held_put} per port

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_env
      reg [TXN_W-1:0] trk_q;
      reg [TXN_W-1:0] wait_get_q;
      reg [TXN_W-1:0] wait_put_q;
      reg [TXN_W-1:0] held_get_q;
      reg [TXN_W-1:0] held_put_q;
      wire free = trk_free_valid_i && !trk_free_src_i[SRC_IO_B] &&
                  (trk_free_src_i[CCP_PORT_W-1:0] == port);
      wire used = crd_use_i[port] || crd_rel_i[port];
      wire gnt_get = crd_wr[port] && !crd_wr_put;
      wire gnt_put = crd_wr[port] && crd_wr_put;
      wire [TXN_W-1:0] txns = trk_q + wait_get_q + wait_put_q + held_get_q + held_put_q;

      always @(posedge clk) begin
        if (f_off) begin
          trk_q      <= {TXN_W{1'b0}};
          wait_get_q <= {TXN_W{1'b0}};
          wait_put_q <= {TXN_W{1'b0}};
          held_get_q <= {TXN_W{1'b0}};
          held_put_q <= {TXN_W{1'b0}};
        end else begin
          trk_q      <= trk_q + (offer_i[port] || crd_use_i[port]) - free;
          wait_get_q <= wait_get_q + (rty_i[port] && !rty_put_i[port]) - gnt_get;
          wait_put_q <= wait_put_q + (rty_i[port] && rty_put_i[port]) - gnt_put;
          held_get_q <= held_get_q + gnt_get - (used && !crd_put_i[port]);
          held_put_q <= held_put_q + gnt_put - (used && crd_put_i[port]);
        end
      end

      assign f_view[port*5*TXN_W+:5*TXN_W] = {
        trk_q, wait_get_q, wait_put_q, held_get_q, held_put_q
      };

      // One head retired per port and cycle.
      assume property (@(posedge clk) f_off ||
                       ((offer_i[port] + rty_i[port] + crd_use_i[port] + crd_rel_i[port]) <= 1));
      // An offer only with the admission flag of its class; a RETRY only without it.
      assume property (@(posedge clk) f_off || !offer_i[port] ||
                       (offer_put_i[port] ? adm_put_ok[port] : adm_get_ok[port]));
      assume property (@(posedge clk) f_off || !rty_i[port] ||
                       !(rty_put_i[port] ? adm_put_ok[port] : adm_get_ok[port]));
      // A credited request only while the client holds a credit of its class.
      assume property (@(posedge clk) f_off || !used ||
                       (crd_put_i[port] ? (held_put_q != 0) : (held_get_q != 0)));
      // A free event only for a request in the tracker.
      assume property (@(posedge clk) f_off || !free || (trk_q != 0));
      // At most CLIENT_TXNS transactions of the client at the home.
      assume property (@(posedge clk) f_off || !(offer_i[port] || rty_i[port]) || (txns < TXN_LIM));
    end
  endgenerate

  ehn_ing_crd_fv_inv #(
    .N_CCP      (N_CCP),
    .REQ_ENTRIES(REQ_ENTRIES),
    .CLIENT_TXNS(CLIENT_TXNS),
    .TXN_W      (TXN_W)
  ) u_inv (
    .clk   (clk),
    .f_off (f_off),
    .view_i(f_view)
  );

endmodule

// Strengthening invariants of ehn_ing_crd in the harness above (reads the module's registers
// by hierarchical name, ehn_ing_crd_fv.u_dut).
// Counts are widened to integers on purpose (no sum can wrap).
/* verilator lint_off WIDTHEXPAND */

module ehn_ing_crd_fv_inv #(
  parameter N_CCP       = 2,
  parameter REQ_ENTRIES = 14,
  parameter CLIENT_TXNS = 64,
  parameter TXN_W       = 8
) (
  input wire                     clk,
  input wire                     f_off,
  input wire [N_CCP*5*TXN_W-1:0] view_i
);

  // The module's sizes (ehn_ing_crd's localparams, same formulas).
  localparam RSV_PORT = (REQ_ENTRIES / (4 * N_CCP) > 1) ? REQ_ENTRIES / (4 * N_CCP) : 1;
  localparam SHR = REQ_ENTRIES - N_CCP * RSV_PORT;
  localparam RSV_PUT = (REQ_ENTRIES / 32 > 1) ? REQ_ENTRIES / 32 : 1;
  localparam GET_POOL = SHR - RSV_PUT;
  localparam CRD_OUT_MAX = 4;

  integer shr;
  integer pend;
  always @* begin
    shr  = ehn_ing_crd_fv.u_dut.crd_shr_q;
    pend = ehn_ing_crd_fv.u_dut.crd_pend_offer_q + ehn_ing_crd_fv.u_dut.crd_pend_gnt_q;
  end

  wire [N_CCP-1:0] offer_q = ehn_ing_crd_fv.u_dut.crd_offer_q;
  wire [N_CCP-1:0] gnt_q = ehn_ing_crd_fv.u_dut.crd_gnt_q;
  wire [N_CCP-1:0] over = ehn_ing_crd_fv.u_dut.crd_over;
  wire [N_CCP-1:0] stl = ehn_ing_crd_fv.u_dut.crd_stl;
  wire [N_CCP-1:0] rty_get_nz = ehn_ing_crd_fv.u_dut.crd_rty_get_nz;
  wire [N_CCP-1:0] rty_put_nz = ehn_ing_crd_fv.u_dut.crd_rty_put_nz;
  wire [2:0] put_ok = ehn_ing_crd_fv.u_dut.crd_put_ok_q;
  wire [2:0] get_ok = ehn_ing_crd_fv.u_dut.crd_get_ok_q;

  // Pool flags: [k] is shr + k below the Put pool (all of it) or the Get pool.
  wire inv_pool_flags = (put_ok == {shr + 2 < SHR, shr + 1 < SHR, shr < SHR}) &&
                        (get_ok == {shr + 2 < GET_POOL, shr + 1 < GET_POOL, shr < GET_POOL});
  // Pending consumptions: the registered offer and credit, one-hot or zero, a pool entry each
  // when their port is at or above its reservation; with them the pool is never exceeded.
  wire inv_pend = (ehn_ing_crd_fv.u_dut.crd_pend_offer_q == |(offer_q & over)) &&
                  (ehn_ing_crd_fv.u_dut.crd_pend_gnt_q == |(gnt_q & over)) &&
                  ((offer_q & (offer_q - 1'b1)) == {N_CCP{1'b0}}) &&
                  ((gnt_q & (gnt_q - 1'b1)) == {N_CCP{1'b0}});
  wire inv_pool_pend = (shr + pend) <= SHR;
  // Any-port flags of live waiters, registered from the same values as the per-port ones.
  wire [N_CCP-1:0] live_get = ehn_ing_crd_fv.u_dut.crd_live_vec_get_q;
  wire [N_CCP-1:0] live_put = ehn_ing_crd_fv.u_dut.crd_live_vec_put_q;
  wire inv_any = (ehn_ing_crd_fv.u_dut.crd_rty_any_get_q == |live_get) &&
                 (ehn_ing_crd_fv.u_dut.crd_rty_any_put_q == |live_put) &&
                 (ehn_ing_crd_fv.u_dut.crd_live_get_q == |(live_get & ~stl)) &&
                 ((live_get & ~rty_get_nz) == {N_CCP{1'b0}}) &&
                 ((live_put & ~rty_put_nz) == {N_CCP{1'b0}});

  // Every checker bound in the module has seen the reset of the first cycle (their
  // assertions are off until then).
  wire inv_seen = ehn_ing_crd_fv.u_dut.u_crd_chk.chk_rst_seen_q &&
                  ehn_ing_crd_fv.u_dut.u_crd_arb.u_arb_chk.chk_rst_seen_q &&
                  ehn_ing_crd_fv.u_dut.u_crd_arb.u_fair_chk.chk_rst_seen_q &&
                  ehn_ing_crd_fv.u_dut.u_crd_arb.u_hold_chk.g_clocked.chk_rst_seen_q;

  always @(posedge clk) begin
    if (!f_off) begin
      inv_seen_a : assert (inv_seen);
      inv_pool_flags_a : assert (inv_pool_flags);
      inv_pend_a : assert (inv_pend);
      inv_pool_pend_a : assert (inv_pool_pend);
      inv_any_a : assert (inv_any);
    end
  end

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      integer cnt;
      integer rel;
      integer rty_get;
      integer rty_put;
      integer crd_get;
      integer crd_put;
      integer trk;
      integer wait_get;
      integer wait_put;
      integer held_get;
      integer held_put;
      always @* begin
        cnt      = ehn_ing_crd_fv.u_dut.g_port[port].cnt_q;
        rel      = ehn_ing_crd_fv.u_dut.g_port[port].rel_q;
        rty_get  = ehn_ing_crd_fv.u_dut.g_port[port].rty_get_q;
        rty_put  = ehn_ing_crd_fv.u_dut.g_port[port].rty_put_q;
        crd_get  = ehn_ing_crd_fv.u_dut.g_port[port].crd_get_q;
        crd_put  = ehn_ing_crd_fv.u_dut.g_port[port].crd_put_q;
        trk      = view_i[port*5*TXN_W+4*TXN_W+:TXN_W];
        wait_get = view_i[port*5*TXN_W+3*TXN_W+:TXN_W];
        wait_put = view_i[port*5*TXN_W+2*TXN_W+:TXN_W];
        held_get = view_i[port*5*TXN_W+1*TXN_W+:TXN_W];
        held_put = view_i[port*5*TXN_W+0*TXN_W+:TXN_W];
      end

      // The client's counts fit its bound (so the harness's own sums do not wrap).
      wire inv_txns = (trk + wait_get + wait_put + held_get + held_put) <= CLIENT_TXNS;
      // The module's counts are the client's view: entries held (the pending offer not yet
      // counted) are the requests in the tracker, the unused credits and the entries still to
      // give back; retried requests and credits per class are the client's.
      wire inv_view = (cnt + offer_q[port] == trk + held_get + held_put + rel) &&
                      (rty_get == wait_get) && (rty_put == wait_put) &&
                      (crd_get == held_get) && (crd_put == held_put);
      // Registered flags equal the compares of the counts they are registered from.
      wire inv_flags = (ehn_ing_crd_fv.u_dut.g_port[port].rsv1_q == (cnt < RSV_PORT)) &&
                       (ehn_ing_crd_fv.u_dut.g_port[port].rsv2_q == (cnt + 1 < RSV_PORT)) &&
                       (ehn_ing_crd_fv.u_dut.g_port[port].over_q == (cnt >= RSV_PORT)) &&
                       (ehn_ing_crd_fv.u_dut.g_port[port].above_q == (cnt > RSV_PORT)) &&
                       (rty_get_nz[port] == (rty_get != 0)) &&
                       (rty_put_nz[port] == (rty_put != 0)) &&
                       (ehn_ing_crd_fv.u_dut.g_port[port].crd_room_q ==
                        (crd_get + crd_put < CRD_OUT_MAX)) &&
                       (ehn_ing_crd_fv.u_dut.crd_rel_nz_q[port] == (rel != 0)) &&
                       (stl[port] == ((&ehn_ing_crd_fv.u_dut.g_port[port].stl_cnt_q) &&
                                      (cnt >= RSV_PORT)));
      // A pending credit fits the cap.
      wire inv_crd_pend = (crd_get + crd_put + gnt_q[port]) <= CRD_OUT_MAX;

      always @(posedge clk) begin
        if (!f_off) begin
          inv_txns_a : assert (inv_txns);
          inv_view_a : assert (inv_view);
          inv_flags_a : assert (inv_flags);
          inv_crd_pend_a : assert (inv_crd_pend);
        end
      end
    end
  endgenerate

endmodule
/* verilator lint_on WIDTHEXPAND */
