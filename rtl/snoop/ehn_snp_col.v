// ehn_snp_col: collection state of every tracker entry (doc/units/snoop.rst).
// Per entry: active (snoops were issued and not all answered), Inv-Acks still expected (one
// bit per port), forward data still expected (with the forwarded port), relaying (with the
// requester's port and txnid), acks received but not yet relayed (one bit per port) and per
// port the snoop sent and not answered (cur) and the count of earlier snoops of the entry
// still unanswered there (stale): an answer counts only as cur's with no stale (ans_ok_o).
// ld_* (the action's snoops) loads one entry. Events of one cycle: per port an INV_ACK
// or SNP_ACK (snp_rsp_*) and a forward done (fwd_done_*), one relay taken (rly_take_i) and one
// snoop timeout (tmo_err_*): each event has its own state bit, so none is lost.
// Isolated ports (iso_i): their Inv-Acks count as given at once. A snoop timeout counts every
// missing Inv-Ack as given; a missing forward answer is then ended by direct transfer's one
// forward done; other answers in that cycle or later are late and illegal.
// done_o[k] pulses once when entry k is active (busy_o) and nothing is expected, left to relay
// or in the relay pipeline (rly_busy_i). tmo_start_o / tmo_stop_o / ent_port_o / tmo_now_o feed
// the safety manager's snoop timer. Unexpected answers change nothing and raise
// flt_illegal_o with the lowest such port and its entry.
// Latency: an event in cycle t updates the state at the end of t; done_o, tmo_start_o and
// tmo_stop_o are registers (done_o[k] in t+2 after the last answer in t); flt_illegal_o two
// cycles after the answer. Handshakes: events only.

module ehn_snp_col (
  clk,
  rst_n,
  ld_valid_i,
  ld_trk_i,
  ld_inv_i,
  ld_fwd_i,
  ld_fwd_port_i,
  ld_lost_i,
  ld_push_i,
  ld_rly_i,
  ld_rly_info_i,
  snp_rsp_valid_i,
  snp_rsp_opcode_i,
  snp_rsp_trk_i,
  fwd_done_valid_i,
  fwd_done_trk_i,
  ans_port_i,
  ans_trk_i,
  q_empty_i,
  ans_ok_o,
  iso_i,
  tmo_err_valid_i,
  tmo_err_kind_i,
  tmo_err_trk_i,
  rly_req_o,
  rly_info_o,
  rly_take_i,
  rly_busy_i,
  done_o,
  busy_o,
  tmo_start_o,
  tmo_stop_o,
  tmo_now_o,
  ent_port_o,
  flt_illegal_o,
  flt_illegal_port_o,
  flt_illegal_trk_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_sm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam INFO_W = CCP_PORT_W + CCP_TXN_W;  // relay destination: {port, txnid}
  // Stale-snoop count of an entry at a port: 0 to 2 exact, 3 saturated (count lost)
  localparam STALE_W = 2;
  localparam [STALE_W-1:0] STALE_NONE = 2'd0;
  localparam [STALE_W-1:0] STALE_ONE = 2'd1;
  localparam [STALE_W-1:0] STALE_SAT = 2'd3;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Load of one entry by an action with snoops (event)
  input wire ld_valid_i;
  input wire [TRK_W-1:0] ld_trk_i;
  input wire [N_CCP-1:0] ld_inv_i;  // ports the action invalidates, isolated ones included
  input wire ld_fwd_i;  // a forward was sent (or is due to an isolated port)
  input wire [CCP_PORT_W-1:0] ld_fwd_port_i;  // port of the forward
  input wire [N_CCP-1:0] ld_lost_i;  // targets whose snoop found its queue full (not sent)
  input wire [N_CCP-1:0] ld_push_i;  // targets whose snoop was queued (sent)
  input wire ld_rly_i;  // relay each Inv-Ack to the requester
  input wire [INFO_W-1:0] ld_rly_info_i;  // requester's {port, txnid}
  // Answers from the client-to-home RSP intake, one per port (events; an isolated port's
  // answers only end its unanswered snoops)
  input wire [N_CCP-1:0] snp_rsp_valid_i;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] snp_rsp_opcode_i;
  input wire [N_CCP*TRK_W-1:0] snp_rsp_trk_i;
  // Forwarded line delivered, from direct transfer, per answering port (events)
  input wire [N_CCP-1:0] fwd_done_valid_i;
  input wire [N_CCP*TRK_W-1:0] fwd_done_trk_i;
  // A forwarded line of port n named entry ans_trk_i (taken or dropped by direct transfer:
  // one-hot or zero, registered event): an answer of the port naming the entry
  input wire [N_CCP-1:0] ans_port_i;
  input wire [TRK_W-1:0] ans_trk_i;
  // Per port: its snoop queue holds nothing (registered state)
  input wire [N_CCP-1:0] q_empty_i;
  // Per entry and port ([k*N_CCP + n]): an answer of port n naming entry k is the answer of
  // entry k's snoop now in collection (registered state; direct transfer takes a forwarded
  // line only with it)
  output wire [TRK_DEPTH*N_CCP-1:0] ans_ok_o;
  // Isolated ports (HN_ISO) and the safety manager's timeout report
  input wire [N_CCP-1:0] iso_i;
  input wire tmo_err_valid_i;
  input wire [TMO_KIND_W-1:0] tmo_err_kind_i;
  input wire [TRK_W-1:0] tmo_err_trk_i;
  // Relay selection
  output wire [TRK_DEPTH-1:0] rly_req_o;  // entry has an Inv-Ack to relay
  output wire [TRK_DEPTH*INFO_W-1:0] rly_info_o;  // entry's relay destination
  input wire [TRK_DEPTH-1:0] rly_take_i;  // one-hot or zero: clear one relay of the entry
  input wire [TRK_DEPTH-1:0] rly_busy_i;  // entry has a relay in the relay pipeline
  // Collection finished (registered pulses)
  output wire [TRK_DEPTH-1:0] done_o;
  // Collection not finished, per tracker entry (registered level: from the load's next cycle
  // until the cycle after done_now; an entry without snoops reads 0)
  output wire [TRK_DEPTH-1:0] busy_o;
  // Snoop timer of the safety manager (registered pulses, registered records, a level)
  output wire [TRK_DEPTH-1:0] tmo_start_o;  // the entry waits for answers from now
  output wire [TRK_DEPTH-1:0] tmo_stop_o;  // the entry's last expected answer was counted
  output wire [TRK_DEPTH-1:0] tmo_now_o;  // the entry waits for an isolated port's forward
  output wire [TRK_DEPTH*SRC_W-1:0] ent_port_o;  // lowest port still to answer
  // Illegal answers (registered record: lowest port and the entry its answer named)
  output wire flt_illegal_o;
  output wire [CCP_PORT_W-1:0] flt_illegal_port_o;
  output wire [TRK_W-1:0] flt_illegal_trk_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_snp_col: N_CCP must be 1 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_snp_col: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Event decode: one one-hot vector over the entries per port and event kind
  // -------------------------------------------------------------------------
  // Bit [n*TRK_DEPTH + k]: port n's event of this cycle names entry k.
  wire [N_CCP*TRK_DEPTH-1:0] col_rsp_dec;  // an INV_ACK or SNP_ACK
  wire [N_CCP*TRK_DEPTH-1:0] col_fwd_dec;
  wire [N_CCP*TRK_DEPTH-1:0] col_ans_dec;  // a forwarded line seen by direct transfer
  wire [          N_CCP-1:0] col_iso_void;  // port n isolated with an empty queue
  wire [          N_CCP-1:0] col_inv_ack;  // port n: a valid INV_ACK
  wire [          N_CCP-1:0] col_snp_ack;  // port n: a valid SNP_ACK
  wire [          N_CCP-1:0] col_opc_bad;  // port n: a valid answer of another opcode
  wire                       col_tmo_snp;  // a snoop timeout in this cycle

  assign col_iso_void = iso_i & q_empty_i;
  assign col_tmo_snp  = tmo_err_valid_i & (tmo_err_kind_i == TMO_SNP);

  genvar port;
  genvar ent;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_dec
      wire [CCP_RSP_OPC_W-1:0] rsp_opc = snp_rsp_opcode_i[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W];
      wire [        TRK_W-1:0] rsp_trk = snp_rsp_trk_i[port*TRK_W+:TRK_W];
      wire [        TRK_W-1:0] fwd_trk = fwd_done_trk_i[port*TRK_W+:TRK_W];
      wire                     rsp_live = snp_rsp_valid_i[port] & ~iso_i[port];

      // SNP_ACK answers a forward without data: a client that holds nothing when the
      // directory-error recovery's Fwd-GetM reaches it (doc/protocol.rst).
      // An isolated port's answers are not counted and not reported; they only end its
      // unanswered snoop of the entry they name (col_rsp_dec is not masked).
      assign col_inv_ack[port] = rsp_live & (rsp_opc == RSPC_INV_ACK);
      assign col_snp_ack[port] = rsp_live & (rsp_opc == RSPC_SNP_ACK);
      assign col_opc_bad[port] = rsp_live & ~col_inv_ack[port] & ~col_snp_ack[port];

      for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
        localparam [TRK_W-1:0] ENT_IDX = ent;
        assign col_rsp_dec[port*TRK_DEPTH+ent] = snp_rsp_valid_i[port] & (rsp_trk == ENT_IDX);
        assign col_fwd_dec[port*TRK_DEPTH+ent] = fwd_done_valid_i[port] & (fwd_trk == ENT_IDX);
        assign col_ans_dec[port*TRK_DEPTH+ent] = ans_port_i[port] & (ans_trk_i == ENT_IDX);
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Per-entry state
  // -------------------------------------------------------------------------
  // Control state of all entries as flat vectors (also read by the bound checker); the next
  // values are computed per entry below. Port n of entry k is bit [k*N_CCP + n].
  reg [TRK_DEPTH-1:0] col_active_q;
  wire [TRK_DEPTH-1:0] col_active_d;
  reg [TRK_DEPTH*N_CCP-1:0] col_inv_q;  // Inv-Ack still expected from port n
  wire [TRK_DEPTH*N_CCP-1:0] col_inv_d;
  reg [TRK_DEPTH-1:0] col_fwd_q;  // forward data still expected
  wire [TRK_DEPTH-1:0] col_fwd_d;
  reg [TRK_DEPTH-1:0] col_lost_q;  // a snoop was not sent: time the entry out now
  wire [TRK_DEPTH-1:0] col_lost_d;
  reg [TRK_DEPTH-1:0] col_fwd_tmo_q;  // timed out: only direct transfer ends the forward
  wire [TRK_DEPTH-1:0] col_fwd_tmo_d;
  reg [TRK_DEPTH-1:0] col_rly_en_q;  // Inv-Acks are relayed to the requester
  wire [TRK_DEPTH-1:0] col_rly_en_d;
  reg [TRK_DEPTH*N_CCP-1:0] col_rly_q;  // port n's Inv-Ack received, relay not yet taken
  wire [TRK_DEPTH*N_CCP-1:0] col_rly_d;
  // This collection's snoop to port n was sent and is not answered (cur), and the count of
  // earlier collections' snoops of entry k still unanswered at port n (stale, saturating)
  reg [TRK_DEPTH*N_CCP-1:0] col_cur_q;
  wire [TRK_DEPTH*N_CCP-1:0] col_cur_d;
  reg [TRK_DEPTH*N_CCP*STALE_W-1:0] col_stale_q;
  wire [TRK_DEPTH*N_CCP*STALE_W-1:0] col_stale_d;
  wire [TRK_DEPTH-1:0] col_done_d;
  wire [TRK_DEPTH-1:0] col_start_d;
  wire [TRK_DEPTH-1:0] col_stop_d;
  wire [TRK_DEPTH*N_CCP-1:0] col_inv_bad;  // port n's INV_ACK to entry k was not expected
  wire [TRK_DEPTH*N_CCP-1:0] col_fwd_bad;  // port n's forward done to entry k: not expected
  wire [TRK_DEPTH*N_CCP-1:0] col_ack_bad;  // port n's SNP_ACK to entry k: not expected

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_active_q  <= {TRK_DEPTH{1'b0}};
      col_inv_q     <= {(TRK_DEPTH * N_CCP) {1'b0}};
      col_fwd_q     <= {TRK_DEPTH{1'b0}};
      col_fwd_tmo_q <= {TRK_DEPTH{1'b0}};
      col_lost_q    <= {TRK_DEPTH{1'b0}};
      col_rly_en_q  <= {TRK_DEPTH{1'b0}};
      col_rly_q     <= {(TRK_DEPTH * N_CCP) {1'b0}};
      col_cur_q     <= {(TRK_DEPTH * N_CCP) {1'b0}};
      col_stale_q   <= {(TRK_DEPTH * N_CCP * STALE_W) {1'b0}};
    end else begin
      col_active_q  <= col_active_d;
      col_inv_q     <= col_inv_d;
      col_fwd_q     <= col_fwd_d;
      col_fwd_tmo_q <= col_fwd_tmo_d;
      col_lost_q    <= col_lost_d;
      col_rly_en_q  <= col_rly_en_d;
      col_rly_q     <= col_rly_d;
      col_cur_q     <= col_cur_d;
      col_stale_q   <= col_stale_d;
    end
  end

  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
      localparam [TRK_W-1:0] ENT_IDX = ent;

      wire                     active_q = col_active_q[ent];
      wire    [     N_CCP-1:0] inv_q = col_inv_q[ent*N_CCP+:N_CCP];
      wire                     fwd_q = col_fwd_q[ent];
      wire                     fwd_tmo_q = col_fwd_tmo_q[ent];
      wire                     rly_en_q = col_rly_en_q[ent];
      wire    [     N_CCP-1:0] rly_q = col_rly_q[ent*N_CCP+:N_CCP];
      wire    [     N_CCP-1:0] cur_q = col_cur_q[ent*N_CCP+:N_CCP];
      wire    [     N_CCP-1:0] ans_any;  // an answer of port n naming the entry
      wire    [     N_CCP-1:0] acc_ok;  // an answer now is the one of this collection
      wire    [     N_CCP-1:0] inv_acc;
      wire    [     N_CCP-1:0] ack_acc;
      reg                      active_d;
      reg     [     N_CCP-1:0] inv_d;
      reg                      fwd_d;
      reg                      fwd_tmo_d;
      reg                      rly_en_d;
      reg     [     N_CCP-1:0] rly_d;
      reg     [CCP_PORT_W-1:0] fwd_port_q;
      reg     [    INFO_W-1:0] info_q;
      reg     [     SRC_W-1:0] ent_port_q;
      wire    [     N_CCP-1:0] inv_hit;
      wire    [     N_CCP-1:0] inv_given;  // Inv-Acks counted in this cycle
      wire    [     N_CCP-1:0] fwd_hit;
      wire    [     N_CCP-1:0] ack_hit;
      wire    [     N_CCP-1:0] fwd_port_oh;  // stored forward port, decoded
      wire    [     N_CCP-1:0] fwd_exp;
      wire    [     N_CCP-1:0] rly_first;
      wire    [     N_CCP-1:0] wait_first;
      reg     [CCP_PORT_W-1:0] wait_port;
      integer                  wait_m;
      /* verilator lint_off UNUSEDSIGNAL */
      wire    [     N_CCP-1:0] rly_above;  // the one-hot lowest bit is used
      wire    [     N_CCP-1:0] wait_above;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                     fwd_ok;
      wire                     fwd_done_ok;
      wire                     fwd_ack_ok;
      wire                     load;
      wire                     tmo;
      wire                     waiting_q;
      wire                     waiting_d;
      wire                     done_now;

      assign load = ld_valid_i & (ld_trk_i == ENT_IDX);
      // A timeout of an entry that no longer waits (its last answer came in the cycle
      // before) changes nothing here.
      assign tmo  = col_tmo_snp & (tmo_err_trk_i == ENT_IDX);

      for (port = 0; port < N_CCP; port = port + 1) begin : g_port
        localparam [CCP_PORT_W-1:0] PORT_IDX = port;
        assign inv_hit[port] = col_rsp_dec[port*TRK_DEPTH+ent] & col_inv_ack[port];
        assign ack_hit[port] = col_rsp_dec[port*TRK_DEPTH+ent] & col_snp_ack[port];
        assign fwd_hit[port] = col_fwd_dec[port*TRK_DEPTH+ent];
        assign fwd_port_oh[port] = (fwd_port_q == PORT_IDX);
        // Any answer of the port naming the entry: an INV_ACK or SNP_ACK (an isolated port's
        // too) or a forwarded line that direct transfer's lane saw.
        assign ans_any[port] = col_rsp_dec[port*TRK_DEPTH+ent] | col_ans_dec[port*TRK_DEPTH+ent];

        // Unanswered snoops. A port answers its snoops in the order received
        // (doc/coherent_port.rst, Ordering rules), so the next answers of port n naming the
        // entry are first those of its stale snoops (earlier collections', left by a timeout
        // or an isolation), then this collection's (cur). An answer with stale non-zero counts
        // one stale snoop off and is never counted; STALE_SAT is sticky: the count is lost,
        // and no answer of the port for the entry is counted any more. Both end while the port
        // is isolated with an empty queue (nothing of it can still be answered by a client
        // that is reset before leaving isolation). A load moves an unanswered cur into stale
        // and sets cur for the snoops it queued.
        reg  [STALE_W-1:0] stale_d;
        reg                cur_d;
        wire [STALE_W-1:0] stale_q = col_stale_q[(ent*N_CCP+port)*STALE_W+:STALE_W];

        always @* begin
          stale_d = stale_q;
          cur_d   = cur_q[port];
          if (ans_any[port]) begin
            if (stale_q == STALE_NONE) begin
              cur_d = 1'b0;
            end else if (stale_q != STALE_SAT) begin
              stale_d = stale_q - STALE_ONE;
            end
          end
          if (col_iso_void[port]) begin
            stale_d = STALE_NONE;
            cur_d   = 1'b0;
          end
          if (load) begin
            if (cur_d && (stale_d != STALE_SAT)) begin
              stale_d = stale_d + STALE_ONE;
            end
            cur_d = ld_push_i[port];
          end
        end

        assign col_stale_d[(ent*N_CCP+port)*STALE_W+:STALE_W] = stale_d;
        assign col_cur_d[ent*N_CCP+port] = cur_d;
        assign acc_ok[port] = cur_q[port] & (stale_q == STALE_NONE);
      end

      assign inv_acc     = inv_hit & acc_ok;
      assign ack_acc     = ack_hit & acc_ok;

      // The one port whose forward answer is expected. The forward is answered by its line
      // delivered (direct transfer's forward done) or by SNP_ACK. After a snoop timeout only
      // direct transfer's forward done ends it: it completes the forward's record (a poisoned
      // write of the line, then exactly one forward done), unless its done came in the
      // timeout's own cycle.
      assign fwd_exp     = {N_CCP{fwd_q}} & fwd_port_oh;
      assign fwd_done_ok = |(fwd_hit & fwd_exp);
      assign fwd_ack_ok  = |(ack_acc & fwd_exp) & ~tmo & ~fwd_tmo_q;
      assign fwd_ok      = fwd_done_ok | fwd_ack_ok;

      // Counted as given: an expected INV_ACK, every expected one of an isolated port, and on
      // a timeout every one still expected.
      assign inv_given   = inv_q & (inv_acc | iso_i | {N_CCP{tmo}});

      // Lowest port with an ack to relay: the one a relay take clears.
      ehn_first_one #(
        .N(N_CCP)
      ) u_rly_first (
        .vec_i  (rly_q),
        .first_o(rly_first),
        .above_o(rly_above)
      );

      // Collection is finished when nothing is expected, nothing is left to relay and no
      // relay of this entry is still in the relay pipeline.
      assign done_now  = active_q & ~|inv_q & ~fwd_q & ~|rly_q & ~rly_busy_i[ent];
      assign waiting_q = |inv_q | fwd_q;
      assign waiting_d = |inv_d | fwd_d;

      always @* begin
        active_d = active_q;
        if (load) begin
          active_d = 1'b1;
        end else if (done_now) begin
          active_d = 1'b0;
        end
      end

      // An INV_ACK clears its port's bit; one that finds the bit clear changes nothing. At
      // the load an isolated port's Inv is answered by the home at once.
      always @* begin
        inv_d = inv_q & ~inv_given;
        if (load) begin
          inv_d = ld_inv_i & ~iso_i;
        end
      end

      always @* begin
        fwd_d = fwd_q & ~fwd_ok;
        if (load) begin
          fwd_d = ld_fwd_i;
        end
      end

      always @* begin
        fwd_tmo_d = (fwd_tmo_q | tmo) & fwd_d;
        if (load) begin
          fwd_tmo_d = 1'b0;
        end
      end

      always @* begin
        rly_en_d = rly_en_q;
        if (load) begin
          rly_en_d = ld_rly_i;
        end else if (done_now) begin
          rly_en_d = 1'b0;
        end
      end

      // A port's relay bit is set by its counted Inv-Ack and cleared when that relay is
      // taken; both never meet on one port (the ack bit is clear once the relay bit is set).
      always @* begin
        rly_d = rly_q | (inv_given & {N_CCP{rly_en_q}});
        if (rly_take_i[ent]) begin
          rly_d = rly_d & ~rly_first;
        end
        if (load) begin
          rly_d = ld_inv_i & iso_i & {N_CCP{ld_rly_i}};
        end
      end

      // Lowest port still to answer, for the snoop timeout's log (registered from the
      // state registers: one cycle behind them).
      ehn_first_one #(
        .N(N_CCP)
      ) u_wait_first (
        .vec_i  (inv_q | fwd_exp),
        .first_o(wait_first),
        .above_o(wait_above)
      );

      always @* begin
        wait_port = {CCP_PORT_W{1'b0}};
        for (wait_m = 0; wait_m < N_CCP; wait_m = wait_m + 1) begin
          wait_port = wait_port | ({CCP_PORT_W{wait_first[wait_m]}} & wait_m[CCP_PORT_W-1:0]);
        end
      end

      // Datapath: written by the load only; read while the entry is active.
      always @(posedge clk) begin
        if (load) begin
          fwd_port_q <= ld_fwd_port_i;
          info_q     <= ld_rly_info_i;
        end
      end

      always @(posedge clk) begin
        if (active_q) begin
          ent_port_q <= {1'b0, wait_port};
        end
      end

      assign col_active_d[ent] = active_d;
      assign col_inv_d[ent*N_CCP+:N_CCP] = inv_d;
      assign col_fwd_d[ent] = fwd_d;
      assign col_fwd_tmo_d[ent] = fwd_tmo_d;
      assign col_rly_en_d[ent] = rly_en_d;
      assign col_rly_d[ent*N_CCP+:N_CCP] = rly_d;
      assign col_done_d[ent] = done_now;
      assign col_start_d[ent] = load & waiting_d;
      assign col_stop_d[ent] = waiting_q & ~waiting_d;
      // Late: any answer in the timeout's cycle, or one that is not this collection's (an
      // earlier snoop's, see unanswered snoops). An answer the entry never expected.
      assign col_inv_bad[ent*N_CCP+:N_CCP] = inv_hit & ~(inv_q & acc_ok &{N_CCP{~tmo}});
      // Late: a forward done in the timeout's cycle (it still ends the forward) and any
      // SNP_ACK from then on.
      assign col_fwd_bad[ent*N_CCP+:N_CCP] = fwd_hit & ~(fwd_exp &{N_CCP{~tmo}});
      assign col_ack_bad[ent*N_CCP+:N_CCP]  = ack_hit &
                                              ~(fwd_exp & acc_ok & {N_CCP{~tmo & ~fwd_tmo_q}});
      assign rly_req_o[ent] = |rly_q;
      assign rly_info_o[ent*INFO_W+:INFO_W] = info_q;
      assign ent_port_o[ent*SRC_W+:SRC_W] = ent_port_q;
      // An entry with a snoop that was never sent keeps that answer expected; its timer is
      // due at once, and the timeout completes it.
      assign col_lost_d[ent] = load ? |ld_lost_i : (col_lost_q[ent] & ~tmo);
      assign tmo_now_o[ent] = |(fwd_exp & iso_i) | col_lost_q[ent];
      assign ans_ok_o[ent*N_CCP+:N_CCP] = acc_ok;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Registered outputs
  // -------------------------------------------------------------------------
  reg [TRK_DEPTH-1:0] col_done_q;
  reg [TRK_DEPTH-1:0] col_start_q;
  reg [TRK_DEPTH-1:0] col_stop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_done_q  <= {TRK_DEPTH{1'b0}};
      col_start_q <= {TRK_DEPTH{1'b0}};
      col_stop_q  <= {TRK_DEPTH{1'b0}};
    end else begin
      col_done_q  <= col_done_d;
      col_start_q <= col_start_d;
      col_stop_q  <= col_stop_d;
    end
  end

  assign done_o      = col_done_q;
  assign busy_o      = col_active_q;
  assign tmo_start_o = col_start_q;
  assign tmo_stop_o  = col_stop_q;

  // -------------------------------------------------------------------------
  // Illegal answers: per port in the first register, the lowest port in the second
  // -------------------------------------------------------------------------
  // The OR over the entries of one port is a balanced tree of clog2(TRK_DEPTH) levels after
  // the decode; the first register cuts it from the port pick.
  wire [      N_CCP-1:0] ill_port_d;
  wire [N_CCP*TRK_W-1:0] ill_trk_d;
  reg  [      N_CCP-1:0] ill_port_q;
  reg  [N_CCP*TRK_W-1:0] ill_trk_q;

  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_ill
      wire [TRK_DEPTH-1:0] inv_bad;
      wire [TRK_DEPTH-1:0] fwd_bad;
      wire [TRK_DEPTH-1:0] ack_bad;
      wire                 rsp_bad;

      for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
        assign inv_bad[ent] = col_inv_bad[ent*N_CCP+port];
        assign fwd_bad[ent] = col_fwd_bad[ent*N_CCP+port];
        assign ack_bad[ent] = col_ack_bad[ent*N_CCP+port];
      end

      assign rsp_bad = |inv_bad | |ack_bad | col_opc_bad[port];
      assign ill_port_d[port] = rsp_bad | |fwd_bad;
      // The entry the bad answer named: the RSP answer's, else the forward done's.
      assign ill_trk_d[port*TRK_W+:TRK_W] = rsp_bad ? snp_rsp_trk_i[port*TRK_W+:TRK_W] :
                                                       fwd_done_trk_i[port*TRK_W+:TRK_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ill_port_q <= {N_CCP{1'b0}};
    end else begin
      ill_port_q <= ill_port_d;
    end
  end

  always @(posedge clk) begin
    ill_trk_q <= ill_trk_d;
  end

  wire    [     N_CCP-1:0] ill_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [     N_CCP-1:0] ill_above;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [     TRK_W-1:0] ill_sel_trk;
  reg                      flt_q;
  reg     [CCP_PORT_W-1:0] flt_port_q;
  reg     [     TRK_W-1:0] flt_trk_q;
  reg     [CCP_PORT_W-1:0] ill_port;
  integer                  port_m;

  ehn_first_one #(
    .N(N_CCP)
  ) u_ill_first (
    .vec_i  (ill_port_q),
    .first_o(ill_first),
    .above_o(ill_above)
  );

  always @* begin
    ill_sel_trk = {TRK_W{1'b0}};
    ill_port    = {CCP_PORT_W{1'b0}};
    for (port_m = 0; port_m < N_CCP; port_m = port_m + 1) begin
      ill_sel_trk = ill_sel_trk | ({TRK_W{ill_first[port_m]}} & ill_trk_q[port_m*TRK_W+:TRK_W]);
      ill_port    = ill_port | ({CCP_PORT_W{ill_first[port_m]}} & port_m[CCP_PORT_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_q <= 1'b0;
    end else begin
      flt_q <= |ill_port_q;
    end
  end

  always @(posedge clk) begin
    if (|ill_port_q) begin
      flt_port_q <= ill_port;
      flt_trk_q  <= ill_sel_trk;
    end
  end

  assign flt_illegal_o      = flt_q;
  assign flt_illegal_port_o = flt_port_q;
  assign flt_illegal_trk_o  = flt_trk_q;

endmodule
