// ehn_ing_crd: admission and credit accounting of the coherent ports (doc/units/ingress.rst).
// Per port: entries held (cnt: requests in the tracker, credits granted and unused, entries
// of dropped credited requests not yet given back), retried requests waiting for a credit and
// credits outstanding, each per class (Get, Put). Shared-pool use shr = sum of cnt above
// RSV_PORT. Admission flags per port and class: no retried request waiting at the port, and a
// reserved entry free or a pool entry for the class (the last RSV_PUT pool entries only for
// Puts) with no live waiter of that class. Credit grant: one port per cycle by weighted round
// robin over the live waiters that may take an entry. A stalled port (reservation held, no
// entry freed for 2**STL_W - 1 cycles) gets no Get-class pool credit while a live port waits.
// Recovery: credits unused for 3 ticks of tick_i (counted while the port's ingress response
// queue is empty) are reclaimed one per cycle (tmo_o); clr_i reclaims them and zeroes the
// retried-request counts. Timing: offer and grant are registered before they change the
// counters; the flags are registered in variants for up to two pending consumptions.
// Latency: a free event in t counts from t+1; a grant decided in t is crd_wr_o in t+1.
// Handshakes: none; inputs are events or levels, crd_wr_o is an event (a CREDIT write).

module ehn_ing_crd (
  clk,
  rst_n,
  cfg_port_weight_i,
  offer_i,
  rty_i,
  rty_put_i,
  crd_use_i,
  crd_rel_i,
  crd_put_i,
  trk_free_valid_i,
  trk_free_src_i,
  irsp_room2_i,
  irsp_empty_i,
  tick_i,
  clr_i,
  gb_i,
  adm_get_ok_o,
  adm_put_ok_o,
  crd_avail_get_o,
  crd_avail_put_o,
  crd_wr_o,
  crd_wr_put_o,
  tmo_o,
  busy_o,
  idle_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter REQ_ENTRIES = 128;  // tracker entries that hold requests

  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"

  localparam RSV_PORT = (REQ_ENTRIES / (4 * N_CCP) > 1) ? REQ_ENTRIES / (4 * N_CCP) : 1;
  localparam SHR = REQ_ENTRIES - N_CCP * RSV_PORT;
  localparam RSV_PUT = (REQ_ENTRIES / 32 > 1) ? REQ_ENTRIES / 32 : 1;
  localparam CNT_W = $clog2(REQ_ENTRIES + 1);
  localparam CMP_W = CNT_W + 2;  // compares of a count plus up to two pending
  localparam TXN_CNT_W = CCP_TXN_W + 1;  // 0 to 64 retried requests or credits per class
  // Credits a port may hold unused (both classes): a client that stops resending cannot take
  // more of the pool than its reservation and these.
  localparam CRD_OUT_MAX = 4;
  localparam [TXN_CNT_W:0] CRD_OUT_LIM = CRD_OUT_MAX;
  // Stall detection: a port that holds at least its reservation and has had no tracker entry
  // freed for 2**STL_W - 1 cycles gets no Get-class credit from the pool while a port that is
  // not stalled waits for one (a client that stopped taking DAT, RSP or SNP does not take the
  // pool entries that the others' traffic frees).
  localparam STL_W = 9;
  localparam [CMP_W-1:0] LIM_RSV = RSV_PORT[CMP_W-1:0];
  localparam [CMP_W-1:0] LIM_PUT = SHR[CMP_W-1:0];
  localparam GET_POOL = SHR - RSV_PUT;
  localparam [CMP_W-1:0] LIM_GET = GET_POOL[CMP_W-1:0];
  // Pool limits with one or two consumptions pending: shr + k < LIMIT as shr < LIMIT - k
  // (SHR >= 2 is checked below; the Get pool may be 1, then "two pending" never fits).
  localparam PUT1 = SHR - 1;
  localparam PUT2 = SHR - 2;
  localparam GET1 = GET_POOL - 1;
  localparam GET2 = (GET_POOL >= 2) ? GET_POOL - 2 : 0;
  localparam [CMP_W-1:0] LIM_PUT1 = PUT1[CMP_W-1:0];
  localparam [CMP_W-1:0] LIM_PUT2 = PUT2[CMP_W-1:0];
  localparam [CMP_W-1:0] LIM_GET1 = GET1[CMP_W-1:0];
  localparam [CMP_W-1:0] LIM_GET2 = GET2[CMP_W-1:0];
  localparam GET2_FITS = (GET_POOL >= 2) ? 1'b1 : 1'b0;
  // Flag values for zero counts (reset)
  localparam RST_RSV2 = (RSV_PORT > 1) ? 1'b1 : 1'b0;
  localparam [2:0] RST_PUT_OK = {SHR > 2, SHR > 1, SHR > 0};
  localparam [2:0] RST_GET_OK = {SHR - RSV_PUT > 2, SHR - RSV_PUT > 1, SHR - RSV_PUT > 0};
  // Credit window: a 2-bit age advanced per tick; the credits are reclaimed when it ends
  // (AGE_END); AGE_LAST is the value one tick before.
  localparam [1:0] AGE_END = 2'd3;
  localparam [1:0] AGE_LAST = 2'd2;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Configuration: HN_PORTCFGn.WEIGHT
  input wire [N_CCP*PORT_WEIGHT_W-1:0] cfg_port_weight_i;
  // Events of the ports (bit n = port n)
  input wire [N_CCP-1:0] offer_i;  // first offer of a head without credit (one-hot)
  input wire [N_CCP-1:0] rty_i;  // a head was retired with RETRY ...
  input wire [N_CCP-1:0] rty_put_i;  // ... of the Put class
  input wire [N_CCP-1:0] crd_use_i;  // a good request used a credit ...
  input wire [N_CCP-1:0] crd_rel_i;  // a dropped request used a credit ...
  input wire [N_CCP-1:0] crd_put_i;  // ... of the Put class
  // Tracker free event
  input wire trk_free_valid_i;
  input wire [SRC_W-1:0] trk_free_src_i;
  // Ingress response queues: at least two entries free; empty (registered at the source)
  input wire [N_CCP-1:0] irsp_room2_i;
  input wire [N_CCP-1:0] irsp_empty_i;
  // Recovery: time base tick (0: no reclaim), port clear (level: isolation or soft reset),
  // a credited head retired without admission (its entry is given back)
  input wire tick_i;
  input wire [N_CCP-1:0] clr_i;
  input wire [N_CCP-1:0] gb_i;
  // Admission flags per port and class, credits outstanding per port and class
  output wire [N_CCP-1:0] adm_get_ok_o;
  output wire [N_CCP-1:0] adm_put_ok_o;
  output wire [N_CCP-1:0] crd_avail_get_o;
  output wire [N_CCP-1:0] crd_avail_put_o;
  // Credit grant, registered: write one CREDIT to port n now
  output wire [N_CCP-1:0] crd_wr_o;
  output wire crd_wr_put_o;
  // Status, registered: credits reclaimed by the window (pulse); credits, retried requests or
  // entries to give back held (level); no entry, credit or retried request held at all
  output wire [N_CCP-1:0] tmo_o;
  output wire [N_CCP-1:0] busy_o;
  output wire idle_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_ing_crd: N_CCP must be 1 to 16");
    end
    if (REQ_ENTRIES < 1 || REQ_ENTRIES > 128) begin : g_bad_entries
      $error("ehn_ing_crd: REQ_ENTRIES must be 1 to 128");
    end
    if (SHR < RSV_PUT + 1) begin : g_bad_pool
      $error("ehn_ing_crd: REQ_ENTRIES must leave a pool of RSV_PUT + 1 after the reserves");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Registered events (the tracker free event is a register at its source)
  // -------------------------------------------------------------------------
  reg  [N_CCP-1:0] crd_offer_q;  // admission offer of the previous cycle
  reg  [N_CCP-1:0] crd_gnt_q;  // credit grant of the previous cycle
  reg              crd_gnt_put_q;
  wire [N_CCP-1:0] crd_gnt_d;
  wire             crd_gnt_put_d;
  wire [N_CCP-1:0] crd_free;  // tracker free event, decoded to its port

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_free_dec
      // Only coherent-port requesters are counted (src bit SRC_IO_B clear).
      assign crd_free[port] = trk_free_valid_i && !trk_free_src_i[SRC_IO_B] &&
                                (trk_free_src_i[CCP_PORT_W-1:0] == port);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_offer_q   <= {N_CCP{1'b0}};
      crd_gnt_q     <= {N_CCP{1'b0}};
      crd_gnt_put_q <= 1'b0;
    end else begin
      crd_offer_q   <= offer_i;
      crd_gnt_q     <= crd_gnt_d;
      crd_gnt_put_q <= crd_gnt_put_d;
    end
  end

  assign crd_wr_o     = crd_gnt_q;
  assign crd_wr_put_o = crd_gnt_put_q;

  // -------------------------------------------------------------------------
  // Per-port counters and flags
  // -------------------------------------------------------------------------
  wire [N_CCP-1:0] crd_rel_nz_d;  // entries of dropped credited requests to give back
  wire [N_CCP-1:0] crd_rel_first;
  wire [N_CCP-1:0] crd_rel_above;
  reg [N_CCP-1:0] crd_rel_nz_q;  // registered: entries to give back
  wire [N_CCP-1:0] crd_rel_take;  // one entry given back now (no free event this cycle)
  wire [N_CCP-1:0] crd_dec;  // cnt - 1 this cycle
  wire [N_CCP-1:0] crd_inc;  // cnt + 1 this cycle (offer or credit, never both)
  wire [N_CCP-1:0] crd_rsv1;  // registered: cnt < RSV_PORT
  wire [N_CCP-1:0] crd_rsv2;  // registered: cnt + 1 < RSV_PORT
  wire [N_CCP-1:0] crd_over;  // registered: cnt >= RSV_PORT (an increment uses the pool)
  wire [N_CCP-1:0] crd_above;  // registered: cnt > RSV_PORT (a decrement frees the pool)
  wire [N_CCP-1:0] crd_rty_get_nz;  // registered: retried Get-class requests wait
  wire [N_CCP-1:0] crd_rty_put_nz;  // registered: retried Put-class requests wait
  wire [N_CCP-1:0] crd_over_d;  // next-state cnt >= RSV_PORT
  wire [N_CCP-1:0] crd_room;  // registered: fewer than CRD_OUT_MAX credits outstanding
  wire [N_CCP-1:0] crd_stl;  // registered: stalled port
  wire [N_CCP-1:0] crd_stl_d;
  // Read only by the bound checker (dv/assertions/ingress)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_CCP*CNT_W-1:0] crd_cnt_all;  // cnt of every port
  wire [N_CCP*4*TXN_CNT_W-1:0] crd_txn_all;  // {rty_get, rty_put, crd_get, crd_put} per port
  wire [N_CCP*TXN_CNT_W-1:0] crd_rel_all;  // entries to give back, per port
  wire [N_CCP-1:0] crd_rcl_all;  // a credit reclaimed now
  wire [N_CCP-1:0] crd_used_all;  // a credit used now
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N_CCP-1:0] crd_rty_get_nz_d;
  wire [N_CCP-1:0] crd_rty_put_nz_d;
  wire [N_CCP-1:0] crd_live_get;  // registered: live waiter of the Get class
  wire [N_CCP-1:0] crd_live_put;
  wire [N_CCP-1:0] crd_live_get_d;
  wire [N_CCP-1:0] crd_live_put_d;
  wire [N_CCP-1:0] crd_busy_d;
  wire [N_CCP-1:0] crd_cnt_zero_d;
  wire [N_CCP-1:0] crd_tmo_d;

  // A free event goes first; in a cycle without one, the lowest port with an entry to give
  // back gives one (from registers: the per-port flags and the tracker's event register).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_rel_nz_q <= {N_CCP{1'b0}};
    end else begin
      crd_rel_nz_q <= crd_rel_nz_d;
    end
  end

  ehn_first_one #(
    .N(N_CCP)
  ) u_rel_first (
    .vec_i  (crd_rel_nz_q),
    .first_o(crd_rel_first),
    .above_o(crd_rel_above)
  );

  assign crd_rel_take = crd_rel_first & {N_CCP{~|crd_free}};
  assign crd_dec      = crd_free | crd_rel_take;
  assign crd_inc      = crd_offer_q | crd_gnt_q;

  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      reg  [    CNT_W-1:0] cnt_q;
      reg  [    CNT_W-1:0] cnt_d;
      reg  [TXN_CNT_W-1:0] rty_get_q;
      reg  [TXN_CNT_W-1:0] rty_put_q;
      reg  [TXN_CNT_W-1:0] crd_get_q;
      reg  [TXN_CNT_W-1:0] crd_put_q;
      reg  [TXN_CNT_W-1:0] rel_q;
      reg  [TXN_CNT_W-1:0] rty_get_d;
      reg  [TXN_CNT_W-1:0] rty_put_d;
      reg  [TXN_CNT_W-1:0] crd_get_d;
      reg  [TXN_CNT_W-1:0] crd_put_d;
      reg  [TXN_CNT_W-1:0] rel_d;
      reg                  rsv1_q;
      reg                  rsv2_q;
      reg                  over_q;
      reg                  rty_get_nz_q;
      reg                  rty_put_nz_q;
      reg                  crd_room_q;  // fewer than CRD_OUT_MAX credits outstanding
      reg                  above_q;
      reg  [    STL_W-1:0] stl_cnt_q;  // cycles since the port's last tracker free, saturating
      reg  [    STL_W-1:0] stl_cnt_d;
      reg                  stl_q;
      wire [    CMP_W-1:0] cnt_ext_d;
      wire                 gnt_get;
      wire                 gnt_put;
      wire                 use_get;
      wire                 use_put;
      wire                 used;  // a credit of the port is used in this cycle
      wire                 held;  // registered: the port holds at least one credit
      reg  [          1:0] age_q;  // credit window: ticks without a credit used
      reg  [          1:0] age_d;
      wire                 age_clr;
      wire                 age_end;
      wire                 age_end_d;  // next-state "window ended"
      wire                 age_adv;
      wire                 recl;  // reclaim the port's credits (window ended or clear)
      wire                 rcl_put;  // one credit reclaimed now, Put class first
      wire                 rcl_get;
      wire                 room_d;

      assign gnt_get   = crd_gnt_q[port] & ~crd_gnt_put_q;
      assign gnt_put   = crd_gnt_q[port] & crd_gnt_put_q;
      assign used      = crd_use_i[port] | crd_rel_i[port];
      assign use_get   = used & ~crd_put_i[port];
      assign use_put   = used & crd_put_i[port];
      assign held      = (|crd_get_q) | (|crd_put_q);

      // The age counts ticks while the port holds credits, uses none and every CREDIT written
      // has left its ingress response queue; a use or holding none clears it.
      assign age_clr   = clr_i[port] | ~held | used;
      assign age_adv   = tick_i & irsp_empty_i[port];
      assign age_end_d = ~age_clr & (age_end | (age_adv & (age_q == AGE_LAST)));

      assign age_end   = age_q == AGE_END;

      // The same 2-bit age as ehn_ing_age, written out here so that this block stands alone
      // (its formal harness reads it without the rest of the ingress).
      always @* begin
        age_d = age_q;
        if (age_clr) begin
          age_d = 2'd0;
        end else if (age_adv && !age_end) begin
          age_d = age_q + 1'b1;
        end
      end

      // One credit per cycle, never in a cycle in which the port's REQ handshake uses one (the
      // count could not then cover both).
      assign recl            = clr_i[port] | age_end;
      assign rcl_put         = recl & ~used & (|crd_put_q);
      assign rcl_get         = recl & ~used & ~(|crd_put_q) & (|crd_get_q);
      assign crd_tmo_d[port] = ~age_end & age_end_d;

      always @* begin
        cnt_d = cnt_q;
        if (crd_inc[port] & ~crd_dec[port]) begin
          cnt_d = cnt_q + 1'b1;
        end
        if (crd_dec[port] & ~crd_inc[port]) begin
          cnt_d = cnt_q - 1'b1;
        end
      end

      // Retried requests waiting: + RETRY, - credit granted, per class; the clear forgets
      // them (they are not entries).
      always @* begin
        rty_get_d = rty_get_q + {{(TXN_CNT_W - 1) {1'b0}}, rty_i[port] & ~rty_put_i[port]} -
                    {{(TXN_CNT_W - 1) {1'b0}}, gnt_get};
        rty_put_d = rty_put_q + {{(TXN_CNT_W - 1) {1'b0}}, rty_i[port] & rty_put_i[port]} -
                    {{(TXN_CNT_W - 1) {1'b0}}, gnt_put};
        if (clr_i[port]) begin
          rty_get_d = {TXN_CNT_W{1'b0}};
          rty_put_d = {TXN_CNT_W{1'b0}};
        end
      end

      // Credits outstanding: + credit granted, - credit used (by a good or a dropped request)
      // or reclaimed.
      always @* begin
        crd_get_d = crd_get_q + {{(TXN_CNT_W - 1) {1'b0}}, gnt_get} -
                    {{(TXN_CNT_W - 1) {1'b0}}, use_get | rcl_get};
        crd_put_d = crd_put_q + {{(TXN_CNT_W - 1) {1'b0}}, gnt_put} -
                    {{(TXN_CNT_W - 1) {1'b0}}, use_put | rcl_put};
      end

      // Entries to give back: + dropped credited request, + credited head retired without
      // admission, + reclaimed credit, - given back. A drop and a reclaim exclude each other.
      always @* begin
        rel_d = rel_q + {{(TXN_CNT_W - 1) {1'b0}}, crd_rel_i[port] | rcl_put | rcl_get} +
                {{(TXN_CNT_W - 1) {1'b0}}, gb_i[port]} -
                {{(TXN_CNT_W - 1) {1'b0}}, crd_rel_take[port]};
      end

      assign cnt_ext_d = {{(CMP_W - CNT_W) {1'b0}}, cnt_d};

      always @* begin
        stl_cnt_d = stl_cnt_q;
        if (crd_free[port]) begin
          stl_cnt_d = {STL_W{1'b0}};
        end else if (~&stl_cnt_q) begin
          stl_cnt_d = stl_cnt_q + 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q        <= {CNT_W{1'b0}};
          rty_get_q    <= {TXN_CNT_W{1'b0}};
          rty_put_q    <= {TXN_CNT_W{1'b0}};
          crd_get_q    <= {TXN_CNT_W{1'b0}};
          crd_put_q    <= {TXN_CNT_W{1'b0}};
          rel_q        <= {TXN_CNT_W{1'b0}};
          rsv1_q       <= 1'b1;
          rsv2_q       <= RST_RSV2;
          over_q       <= 1'b0;
          rty_get_nz_q <= 1'b0;
          rty_put_nz_q <= 1'b0;
          crd_room_q   <= 1'b1;
          above_q      <= 1'b0;
          stl_cnt_q    <= {STL_W{1'b0}};
          stl_q        <= 1'b0;
          age_q        <= 2'd0;
        end else begin
          cnt_q        <= cnt_d;
          rty_get_q    <= rty_get_d;
          rty_put_q    <= rty_put_d;
          crd_get_q    <= crd_get_d;
          crd_put_q    <= crd_put_d;
          rel_q        <= rel_d;
          rsv1_q       <= cnt_ext_d < LIM_RSV;
          rsv2_q       <= (cnt_ext_d + 1'b1) < LIM_RSV;
          over_q       <= crd_over_d[port];
          rty_get_nz_q <= crd_rty_get_nz_d[port];
          rty_put_nz_q <= crd_rty_put_nz_d[port];
          crd_room_q   <= room_d;
          above_q      <= cnt_ext_d > LIM_RSV;
          stl_cnt_q    <= stl_cnt_d;
          stl_q        <= crd_stl_d[port];
          age_q        <= age_d;
        end
      end

      // Live waiter: retried requests of the class, room for more credits and for a CREDIT,
      // not reclaiming and not cleared (registered, from next-state values where they exist).
      assign room_d = ({1'b0, crd_get_d} + {1'b0, crd_put_d}) < CRD_OUT_LIM;
      assign crd_live_get_d[port] = crd_rty_get_nz_d[port] & room_d & irsp_room2_i[port] &
                                    ~clr_i[port] & ~age_end_d;
      assign crd_live_put_d[port] = crd_rty_put_nz_d[port] & room_d & irsp_room2_i[port] &
                                    ~clr_i[port] & ~age_end_d;
      assign crd_busy_d[port] = (|rty_get_d) | (|rty_put_d) | (|crd_get_d) | (|crd_put_d) |
                                (|rel_d);
      assign crd_cnt_zero_d[port] = cnt_d == {CNT_W{1'b0}};

      assign crd_rsv1[port] = rsv1_q;
      assign crd_rsv2[port] = rsv2_q;
      assign crd_over[port] = over_q;
      assign crd_over_d[port] = cnt_ext_d >= LIM_RSV;
      assign crd_rty_get_nz_d[port] = |rty_get_d;
      assign crd_rty_put_nz_d[port] = |rty_put_d;
      assign crd_above[port] = above_q;
      assign crd_rel_nz_d[port] = |rel_d;
      assign crd_rty_get_nz[port] = rty_get_nz_q;
      assign crd_rty_put_nz[port] = rty_put_nz_q;
      assign crd_room[port] = crd_room_q;
      assign crd_stl[port] = stl_q;
      assign crd_stl_d[port] = (&stl_cnt_d) & crd_over_d[port];
      assign crd_avail_get_o[port] = |crd_get_q;
      assign crd_avail_put_o[port] = |crd_put_q;
      // Counts side by side, for the bound checker
      assign crd_cnt_all[port*CNT_W+:CNT_W] = cnt_q;
      assign crd_txn_all[port*4*TXN_CNT_W+:4*TXN_CNT_W] = {
        rty_get_q, rty_put_q, crd_get_q, crd_put_q
      };
      assign crd_rel_all[port*TXN_CNT_W+:TXN_CNT_W] = rel_q;
      assign crd_rcl_all[port] = rcl_put | rcl_get;
      assign crd_used_all[port] = used;
    end
  endgenerate

  wire crd_unused_above;
  assign crd_unused_above = ^crd_rel_above;

  // -------------------------------------------------------------------------
  // Shared-pool use and its flags
  // -------------------------------------------------------------------------
  // An increment of a port at or above its reservation takes a pool entry; a decrement of a
  // port above it gives one back; an increment and a decrement of one port cancel.
  reg  [CNT_W-1:0] crd_shr_q;
  reg  [CNT_W-1:0] crd_shr_d;
  reg  [CNT_W-1:0] crd_shr_delta;  // -1 to +2, two's complement
  wire             crd_up_offer;
  wire             crd_up_gnt;
  wire             crd_down;
  wire [CMP_W-1:0] crd_shr_ext_d;
  reg  [      2:0] crd_put_ok_q;  // [k]: shr + k < SHR
  reg  [      2:0] crd_get_ok_q;  // [k]: shr + k < SHR - RSV_PUT

  assign crd_up_offer = |(crd_offer_q & crd_over & ~crd_dec);
  assign crd_up_gnt   = |(crd_gnt_q & crd_over & ~crd_dec);
  assign crd_down     = |(crd_dec & crd_above & ~crd_inc);

  // One adder: the three events give a delta of -1 to +2.
  always @* begin
    case ({
      crd_up_offer, crd_up_gnt, crd_down
    })
      3'b001:  crd_shr_delta = {CNT_W{1'b1}};
      3'b010:  crd_shr_delta = {{(CNT_W - 1) {1'b0}}, 1'b1};
      3'b100:  crd_shr_delta = {{(CNT_W - 1) {1'b0}}, 1'b1};
      3'b110:  crd_shr_delta = {{(CNT_W - 2) {1'b0}}, 2'd2};
      3'b111:  crd_shr_delta = {{(CNT_W - 1) {1'b0}}, 1'b1};
      default: crd_shr_delta = {CNT_W{1'b0}};
    endcase
  end

  always @* begin
    crd_shr_d = crd_shr_q + crd_shr_delta;
  end

  assign crd_shr_ext_d = {{(CMP_W - CNT_W) {1'b0}}, crd_shr_d};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_shr_q    <= {CNT_W{1'b0}};
      crd_put_ok_q <= RST_PUT_OK;
      crd_get_ok_q <= RST_GET_OK;
    end else begin
      crd_shr_q       <= crd_shr_d;
      crd_put_ok_q[0] <= crd_shr_ext_d < LIM_PUT;
      crd_put_ok_q[1] <= crd_shr_ext_d < LIM_PUT1;
      crd_put_ok_q[2] <= crd_shr_ext_d < LIM_PUT2;
      crd_get_ok_q[0] <= crd_shr_ext_d < LIM_GET;
      crd_get_ok_q[1] <= crd_shr_ext_d < LIM_GET1;
      crd_get_ok_q[2] <= GET2_FITS & (crd_shr_ext_d < LIM_GET2);
    end
  end

  // -------------------------------------------------------------------------
  // Flags corrected for the pending consumptions (registered offer and credit)
  // -------------------------------------------------------------------------
  reg              crd_pend_offer_q;  // the pending offer takes a pool entry
  reg              crd_pend_gnt_q;  // the pending credit takes a pool entry
  reg              crd_rty_any_get_q;  // some port is a live waiter of the Get class
  reg              crd_rty_any_put_q;
  reg              crd_live_get_q;  // a live Get-class waiter is not stalled
  reg  [N_CCP-1:0] crd_live_vec_get_q;  // live waiters per port and class
  reg  [N_CCP-1:0] crd_live_vec_put_q;
  reg              crd_pool_put;  // a pool entry for a Put-class consumption
  reg              crd_pool_get;
  wire [N_CCP-1:0] crd_rsv_ok;  // a reserved entry of the port is free
  wire [N_CCP-1:0] crd_rty_pend;  // the port has retried requests waiting

  // Registered from the next-state values, so the flags below are a few gates from
  // registers: the pending registers and the port counts they are checked against.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_pend_offer_q   <= 1'b0;
      crd_pend_gnt_q     <= 1'b0;
      crd_rty_any_get_q  <= 1'b0;
      crd_rty_any_put_q  <= 1'b0;
      crd_live_get_q     <= 1'b0;
      crd_live_vec_get_q <= {N_CCP{1'b0}};
      crd_live_vec_put_q <= {N_CCP{1'b0}};
    end else begin
      crd_pend_offer_q   <= |(offer_i & crd_over_d);
      crd_pend_gnt_q     <= |(crd_gnt_d & crd_over_d);
      crd_rty_any_get_q  <= |crd_live_get_d;
      crd_rty_any_put_q  <= |crd_live_put_d;
      crd_live_get_q     <= |(crd_live_get_d & ~crd_stl_d);
      crd_live_vec_get_q <= crd_live_get_d;
      crd_live_vec_put_q <= crd_live_put_d;
    end
  end

  assign crd_live_get = crd_live_vec_get_q;
  assign crd_live_put = crd_live_vec_put_q;

  always @* begin
    case ({
      crd_pend_offer_q, crd_pend_gnt_q
    })
      2'b00:   crd_pool_put = crd_put_ok_q[0];
      2'b11:   crd_pool_put = crd_put_ok_q[2];
      default: crd_pool_put = crd_put_ok_q[1];
    endcase
  end

  always @* begin
    case ({
      crd_pend_offer_q, crd_pend_gnt_q
    })
      2'b00:   crd_pool_get = crd_get_ok_q[0];
      2'b11:   crd_pool_get = crd_get_ok_q[2];
      default: crd_pool_get = crd_get_ok_q[1];
    endcase
  end

  // One pending consumption per port at most (an offer and a credit exclude each other).
  assign crd_rsv_ok   = (crd_inc & crd_rsv2) | (~crd_inc & crd_rsv1);
  assign crd_rty_pend = crd_rty_get_nz | crd_rty_put_nz;

  assign adm_get_ok_o = ~crd_rty_pend & (crd_rsv_ok | {N_CCP{crd_pool_get & ~crd_rty_any_get_q}});
  assign adm_put_ok_o = ~crd_rty_pend & (crd_rsv_ok | {N_CCP{crd_pool_put & ~crd_rty_any_put_q}});

  // -------------------------------------------------------------------------
  // Credit grant: weighted round robin over the candidate ports, Put class first
  // -------------------------------------------------------------------------
  wire [                            N_CCP-1:0] crd_cand_put;
  wire [                            N_CCP-1:0] crd_cand_get;
  wire [                            N_CCP-1:0] crd_cand;
  wire [                            N_CCP-1:0] crd_stl_hold;
  wire [                            N_CCP-1:0] crd_arb_gnt;
  wire [((N_CCP > 1) ? $clog2(N_CCP) : 1)-1:0] crd_arb_idx;

  // Candidates are live waiters (the registers that make up the pool flags' "no live waiter"
  // condition), so a pool credit and a pool admission of one class never share a cycle. A
  // port granted in the previous cycle waits one cycle: its counts are not updated yet. A
  // port holding CRD_OUT_MAX unused credits gets no more until it resends; a cleared port none.
  assign crd_cand_put = crd_live_put & (crd_rsv_ok | {N_CCP{crd_pool_put}}) & irsp_room2_i &
                        crd_room & ~crd_gnt_q & ~clr_i;
  // A stalled port takes no pool entry for Gets while a port that is not stalled waits.
  assign crd_stl_hold = crd_stl & {N_CCP{crd_live_get_q}};
  assign crd_cand_get = crd_live_get & (crd_rsv_ok | ({N_CCP{crd_pool_get}} & ~crd_stl_hold)) &
                        irsp_room2_i & crd_room & ~crd_gnt_q & ~clr_i;
  assign crd_cand = crd_cand_put | crd_cand_get;

  ehn_wrr_arb #(
    .N       (N_CCP),
    .WEIGHT_W(PORT_WEIGHT_W)
  ) u_crd_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (crd_cand),
    .weight_i (cfg_port_weight_i),
    .take_i   (|crd_cand),
    .gnt_o    (crd_arb_gnt),
    .gnt_idx_o(crd_arb_idx)
  );

  wire crd_unused_idx;
  assign crd_unused_idx = ^crd_arb_idx;

  assign crd_gnt_d      = crd_arb_gnt;
  assign crd_gnt_put_d  = |(crd_arb_gnt & crd_cand_put);

  // -------------------------------------------------------------------------
  // Status outputs, registered
  // -------------------------------------------------------------------------
  reg [N_CCP-1:0] crd_tmo_q;
  reg [N_CCP-1:0] crd_busy_q;
  reg             crd_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_tmo_q  <= {N_CCP{1'b0}};
      crd_busy_q <= {N_CCP{1'b0}};
      crd_idle_q <= 1'b1;
    end else begin
      crd_tmo_q  <= crd_tmo_d;
      crd_busy_q <= crd_busy_d;
      crd_idle_q <= ~|crd_busy_d & (&crd_cnt_zero_d) & ~|offer_i & ~|crd_gnt_d;
    end
  end

  assign tmo_o  = crd_tmo_q;
  assign busy_o = crd_busy_q;
  assign idle_o = crd_idle_q;

endmodule
