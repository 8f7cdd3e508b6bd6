// ehn_snp_rly: relay selection and the relay output register (doc/units/snoop.rst).
// S1: a round-robin arbiter (ehn_rr_arb) over the entries with an Inv-Ack to relay picks one
// per cycle and its one-hot grant is registered (S1 register); in the next cycle take_o (the
// new S1 one-hot) has the collection state clear that entry's relay bit, and the entry sits
// out that cycle's arbitration. S2: the entry's relay destination {port, txnid} and index are
// selected by the registered one-hot (one AND-OR over the entries) into the rly_* register.
// busy_o marks the entries whose relay sits in S1 or S2, so that their collection does not
// finish before the relay has left. Relay credits: per port, the free entries of its relay
// queue in the RSP output, less the relays on their way; an entry takes part in the
// arbitration only while its port has two credits or more (registered), so a requester that
// stops taking RSP holds only its own relays. A relay is dropped (taken at the output without
// rly_valid_o, no credit) when its entry's requester was answered RSPH_ERR (kill_i, for any
// cause) or its port was isolated and had stopped taking RSP (stop_i) when it was granted;
// that is decided once, as it enters S1, and only a relay that is sent takes a credit.
// Latency: a request seen in cycle t is taken in t, in S1 in t+1 and valid on rly_* in t+2
// when nothing waits ahead of it. Throughput: one relay per cycle.
// Handshakes: rly_* is valid/ready (valid and payload held until ready); rly_ready_i may
// depend on rly_port_o. S1 advances when S2 is empty or leaves; a take happens only when S1
// is empty or advances.

module ehn_snp_rly (
  clk,
  rst_n,
  req_i,
  info_i,
  take_o,
  busy_o,
  iso_i,
  stop_i,
  kill_i,
  crd_ret_i,
  crd_ok_o,
  rly_valid_o,
  rly_ready_i,
  rly_port_o,
  rly_txnid_o,
  rly_hid_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam HID_PAD_W = CCP_HID_W - TRK_W;
  localparam INFO_W = CCP_PORT_W + CCP_TXN_W;  // relay destination: {port, txnid}
  localparam SEL_W = INFO_W + 1 + TRK_W;  // selected in S2: {destination, kill, entry index}
  localparam CRD_W = $clog2(CCP_HRSP_Q_DEPTH + 1);
  localparam [CRD_W-1:0] CRD_INIT = CCP_HRSP_Q_DEPTH[CRD_W-1:0];
  // A grant of this cycle and the one of the previous cycle (in S1, counted at the end of
  // this cycle) are not yet counted when the registered eligibility is read.
  localparam [CRD_W-1:0] CRD_MIN = 2;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Collection state
  input wire [TRK_DEPTH-1:0] req_i;  // entry has an Inv-Ack to relay
  input wire [TRK_DEPTH*INFO_W-1:0] info_i;  // entry's relay destination
  output wire [TRK_DEPTH-1:0] take_o;  // one-hot or zero: the relay taken in the last cycle
  output wire [TRK_DEPTH-1:0] busy_o;  // entry has a relay in S1 or S2
  // Isolated ports; ports that have stopped taking RSP (tracker, registered); entries whose
  // requester was answered RSPH_ERR (tracker, registered level)
  input wire [N_CCP-1:0] iso_i;
  input wire [N_CCP-1:0] stop_i;
  input wire [TRK_DEPTH-1:0] kill_i;  // entry k's requester was answered RSPH_ERR
  // Relay credits returned (a relay left port n's relay queue), and per port two credits or
  // more (registered, to the tracker's stop timer)
  input wire [N_CCP-1:0] crd_ret_i;
  output wire [N_CCP-1:0] crd_ok_o;
  // Relayed Inv-Ack toward the requester's home-to-client RSP link (registered)
  output wire rly_valid_o;
  input wire rly_ready_i;
  output wire [CCP_PORT_W-1:0] rly_port_o;
  output wire [CCP_TXN_W-1:0] rly_txnid_o;
  output wire [CCP_HID_W-1:0] rly_hid_o;

  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_snp_rly: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  genvar ent;

  wire [TRK_DEPTH-1:0] rsel_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    TRK_W-1:0] rsel_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRK_DEPTH-1:0] rsel_req;
  wire [TRK_DEPTH-1:0] rsel_ent_ok;  // the entry's destination port may take a relay
  wire [    N_CCP-1:0] rsel_port_ok;
  reg  [    N_CCP-1:0] rsel_crd_ok_q;
  wire                 rsel_any;
  wire                 rsel_take;
  wire                 rsel_ready_s1;
  wire                 rsel_move_s1;
  reg                  rsel_valid_s1_q;
  reg                  rsel_valid_s1_d;
  reg                  rsel_new_s1_q;  // S1 was loaded in the previous cycle
  reg  [TRK_DEPTH-1:0] rsel_oh_s1_q;
  wire [TRK_DEPTH-1:0] rsel_oh_s1;
  wire [    TRK_W-1:0] rsel_idx_s1;
  wire [   INFO_W-1:0] rsel_info_s1;
  reg                  rsel_valid_s2_q;
  reg                  rsel_valid_s2_d;
  reg  [    TRK_W-1:0] rsel_idx_s2_q;
  reg  [   INFO_W-1:0] rsel_info_s2_q;
  wire                 rsel_s2_ready;  // the output relay leaves (sent or dropped)
  reg                  rsel_drop_s2_q;  // the output relay is dropped
  wire                 take_o_any;  // S1 holds a relay taken in the previous cycle

  // -------------------------------------------------------------------------
  // Relay credits per port, and the ports whose relays are dropped
  // -------------------------------------------------------------------------
  // A relay is counted when it enters S1 (the cycle after its grant) unless it is dropped;
  // its credit returns when it leaves the port's relay queue (crd_ret_i). A relay is dropped
  // when its entry is killed (kill_i, read as it enters S1) or when its port was isolated and
  // stopped in the cycle of its grant (rsel_stop_q). So a counted relay was granted on its
  // port's credit and finds room in the relay queue, and a dropped one never takes a credit.
  // kill_i rises in the cycle after the tracker writes RSPH_ERR into the entry's response. A
  // relay that enters S1 before that is sent: S1 and S2 take one cycle each, so it is in the
  // port's relay queue at least one cycle before that RSPH_ERR can reach the head of the
  // port's tracker response queue (the cycle count is given where the tracker makes the flag,
  // ehn_trk_entry). For an isolation kill_i follows iso_i by two cycles (the tracker registers
  // the isolation, then the flag): a port's relays are not granted in the first cycle of its
  // isolation (rsel_hold), so every relay granted after the isolation has started enters S1
  // with its kill_i known.
  wire [    N_CCP-1:0] rsel_dec;  // a counted relay entered S1
  wire                 rsel_cnt_s1;  // S1's relay is counted (sent)
  wire                 rsel_kill_s1;  // S1's entry is killed
  wire [    N_CCP-1:0] rsel_port_s1_oh;
  reg  [    N_CCP-1:0] rsel_stop_q;  // the port was isolated and stopped in the last cycle
  reg  [    N_CCP-1:0] rsel_iso_q;  // iso_i of the last cycle
  wire [    N_CCP-1:0] rsel_hold;  // first cycle of the port's isolation: no grant

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_crd
      localparam [CCP_PORT_W-1:0] PORT_IDX = port;
      reg [CRD_W-1:0] crd_q;
      reg [CRD_W-1:0] crd_d;

      assign rsel_port_s1_oh[port] = rsel_info_s1[CCP_TXN_W+:CCP_PORT_W] == PORT_IDX;
      assign rsel_dec[port]        = take_o_any & rsel_cnt_s1 & rsel_port_s1_oh[port];

      always @* begin
        crd_d = crd_q;
        if (crd_ret_i[port] & ~rsel_dec[port]) begin
          crd_d = crd_q + {{(CRD_W - 1) {1'b0}}, 1'b1};
        end
        if (~crd_ret_i[port] & rsel_dec[port]) begin
          crd_d = crd_q - {{(CRD_W - 1) {1'b0}}, 1'b1};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          crd_q               <= CRD_INIT;
          rsel_crd_ok_q[port] <= 1'b1;
        end else begin
          crd_q               <= crd_d;
          rsel_crd_ok_q[port] <= crd_d >= CRD_MIN;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsel_stop_q <= {N_CCP{1'b0}};
      rsel_iso_q  <= {N_CCP{1'b0}};
    end else begin
      rsel_stop_q <= iso_i & stop_i;
      rsel_iso_q  <= iso_i;
    end
  end

  assign rsel_hold    = iso_i & ~rsel_iso_q;
  assign rsel_port_ok = (rsel_crd_ok_q | (iso_i & stop_i)) & ~rsel_hold;
  assign crd_ok_o     = rsel_crd_ok_q;

  // Per entry: the registered eligibility of its destination port (AND-OR over the ports
  // with the entry's stored port decoded); a killed entry's relays are always taken.
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent_ok
      wire [N_CCP-1:0] dst_oh;
      for (port = 0; port < N_CCP; port = port + 1) begin : g_port
        localparam [CCP_PORT_W-1:0] PORT_IDX = port;
        assign dst_oh[port] = info_i[ent*INFO_W+CCP_TXN_W+:CCP_PORT_W] == PORT_IDX;
      end
      assign rsel_ent_ok[ent] = |(dst_oh & rsel_port_ok) | kill_i[ent];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // S1: selection
  // -------------------------------------------------------------------------
  // The entry taken in the previous cycle has its relay bit cleared in this cycle (take_o),
  // so its request is still the old one: it is masked for this cycle. The clear is thereby
  // fed from registers only and the arbiter's grant ends in the S1 register and the
  // arbiter's priority, never in the collection state.
  assign rsel_req = req_i & ~take_o & rsel_ent_ok;
  assign rsel_any = |rsel_req;

  ehn_rr_arb #(
    .N(TRK_DEPTH)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (rsel_req),
    .take_i   (rsel_take),
    .gnt_o    (rsel_gnt),
    .gnt_idx_o(rsel_gnt_idx)
  );

  // S2 takes S1's relay when S2 is empty or its relay leaves; S1 takes a new one when it is
  // empty or its relay moves on.
  assign rsel_move_s1  = rsel_valid_s1_q & (~rsel_valid_s2_q | rsel_s2_ready);
  assign rsel_ready_s1 = ~rsel_valid_s1_q | rsel_move_s1;
  assign rsel_take     = rsel_any & rsel_ready_s1;
  assign take_o        = rsel_oh_s1_q & {TRK_DEPTH{rsel_new_s1_q}};
  assign take_o_any    = rsel_new_s1_q;

  always @* begin
    rsel_valid_s1_d = rsel_valid_s1_q;
    if (rsel_take) begin
      rsel_valid_s1_d = 1'b1;
    end else if (rsel_move_s1) begin
      rsel_valid_s1_d = 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // S2: destination select and output register
  // -------------------------------------------------------------------------
  // The stored one-hot is meaningful only while S1 is valid.
  assign rsel_oh_s1 = rsel_oh_s1_q & {TRK_DEPTH{rsel_valid_s1_q}};

  // AND-OR select of the entry's {destination, kill, index}: one AND level and an OR tree of
  // clog2(TRK_DEPTH) levels per bit. The index is a constant per entry, so the same tree
  // encodes the one-hot.
  wire [TRK_DEPTH*SEL_W-1:0] rsel_sel_in;
  wire [          SEL_W-1:0] rsel_sel_s1;

  genvar sel_b;
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_sel_in
      localparam [TRK_W-1:0] ENT_IDX = ent;
      assign rsel_sel_in[ent*SEL_W+:SEL_W] = {info_i[ent*INFO_W+:INFO_W], kill_i[ent], ENT_IDX};
    end
    for (sel_b = 0; sel_b < SEL_W; sel_b = sel_b + 1) begin : g_sel
      wire [TRK_DEPTH-1:0] col;
      for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
        assign col[ent] = rsel_sel_in[ent*SEL_W+sel_b] & rsel_oh_s1[ent];
      end
      assign rsel_sel_s1[sel_b] = |col;
    end
  endgenerate

  assign rsel_idx_s1  = rsel_sel_s1[0+:TRK_W];
  assign rsel_kill_s1 = rsel_sel_s1[TRK_W];
  assign rsel_info_s1 = rsel_sel_s1[TRK_W+1+:INFO_W];

  always @* begin
    rsel_valid_s2_d = rsel_valid_s2_q;
    if (rsel_move_s1) begin
      rsel_valid_s2_d = 1'b1;
    end else if (rsel_s2_ready) begin
      rsel_valid_s2_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsel_valid_s1_q <= 1'b0;
      rsel_new_s1_q   <= 1'b0;
      rsel_valid_s2_q <= 1'b0;
    end else begin
      rsel_valid_s1_q <= rsel_valid_s1_d;
      rsel_new_s1_q   <= rsel_take;
      rsel_valid_s2_q <= rsel_valid_s2_d;
    end
  end

  always @(posedge clk) begin
    if (rsel_take) begin
      rsel_oh_s1_q <= rsel_gnt;
    end
  end

  always @(posedge clk) begin
    if (rsel_move_s1) begin
      rsel_idx_s2_q  <= rsel_idx_s1;
      rsel_info_s2_q <= rsel_info_s1;
      rsel_drop_s2_q <= ~rsel_cnt_s1;
    end
  end

  // S1's relay is sent (counted) unless its entry is killed or its port was isolated and
  // stopped when it was granted, decided in the cycle it enters S1 and kept with it.
  reg  rsel_cnt_s1_q;
  wire rsel_cnt_new;

  assign rsel_cnt_new = ~rsel_kill_s1 & ~|(rsel_port_s1_oh & rsel_stop_q);

  always @(posedge clk) begin
    if (take_o_any) begin
      rsel_cnt_s1_q <= rsel_cnt_new;
    end
  end

  assign rsel_cnt_s1 = take_o_any ? rsel_cnt_new : rsel_cnt_s1_q;

  // -------------------------------------------------------------------------
  // Entries with a relay in flight
  // -------------------------------------------------------------------------
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_busy
      localparam [TRK_W-1:0] ENT_IDX = ent;
      assign busy_o[ent] = rsel_oh_s1[ent] | (rsel_valid_s2_q & (rsel_idx_s2_q == ENT_IDX));
    end
  endgenerate

  // A relay that is sent was counted, so its relay queue has room and rly_ready_i is high.
  assign rsel_s2_ready = rly_ready_i | rsel_drop_s2_q;
  assign rly_valid_o   = rsel_valid_s2_q & ~rsel_drop_s2_q;
  assign rly_port_o    = rsel_info_s2_q[CCP_TXN_W+:CCP_PORT_W];
  assign rly_txnid_o   = rsel_info_s2_q[0+:CCP_TXN_W];

  generate
    if (HID_PAD_W > 0) begin : g_hid_pad
      assign rly_hid_o = {{HID_PAD_W{1'b0}}, rsel_idx_s2_q};
    end else begin : g_hid
      assign rly_hid_o = rsel_idx_s2_q;
    end
  endgenerate

endmodule
