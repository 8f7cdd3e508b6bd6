// ehn_snp_rly: relay selection and the relay output register (doc/units/snoop.rst).
// S1: a round-robin arbiter (ehn_rr_arb) over the entries with an Inv-Ack to relay picks one
// per cycle and its one-hot grant is registered (S1 register); in the next cycle take_o (the
// new S1 one-hot) has the collection state clear that entry's relay bit, and the entry sits
// out that cycle's arbitration. S2: the entry's relay destination {port, txnid} and index are
// selected by the registered one-hot (one AND-OR over the entries) into the rly_* register.
// busy_o marks the entries whose relay sits in S1 or S2, so that their collection does not
// finish before the relay has left.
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
  rly_valid_o,
  rly_ready_i,
  rly_port_o,
  rly_txnid_o,
  rly_hid_o
);

  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam HID_PAD_W = CCP_HID_W - TRK_W;
  localparam INFO_W = CCP_PORT_W + CCP_TXN_W;  // relay destination: {port, txnid}
  localparam SEL_W = INFO_W + TRK_W;  // selected in S2: {destination, entry index}

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Collection state
  input wire [TRK_DEPTH-1:0] req_i;  // entry has an Inv-Ack to relay
  input wire [TRK_DEPTH*INFO_W-1:0] info_i;  // entry's relay destination
  output wire [TRK_DEPTH-1:0] take_o;  // one-hot or zero: the relay taken in the last cycle
  output wire [TRK_DEPTH-1:0] busy_o;  // entry has a relay in S1 or S2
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

  wire [TRK_DEPTH-1:0] rsel_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    TRK_W-1:0] rsel_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRK_DEPTH-1:0] rsel_req;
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

  // -------------------------------------------------------------------------
  // S1: selection
  // -------------------------------------------------------------------------
  // The entry taken in the previous cycle has its relay bit cleared in this cycle (take_o),
  // so its request is still the old one: it is masked for this cycle. The clear is thereby
  // fed from registers only and the arbiter's grant ends in the S1 register and the
  // arbiter's priority, never in the collection state.
  assign rsel_req = req_i & ~take_o;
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
  assign rsel_move_s1  = rsel_valid_s1_q & (~rsel_valid_s2_q | rly_ready_i);
  assign rsel_ready_s1 = ~rsel_valid_s1_q | rsel_move_s1;
  assign rsel_take     = rsel_any & rsel_ready_s1;
  assign take_o        = rsel_oh_s1_q & {TRK_DEPTH{rsel_new_s1_q}};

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

  // AND-OR select of the entry's {destination, index}: one AND level and an OR tree of
  // clog2(TRK_DEPTH) levels per bit. The index is a constant per entry, so the same tree
  // encodes the one-hot.
  wire [TRK_DEPTH*SEL_W-1:0] rsel_sel_in;
  wire [          SEL_W-1:0] rsel_sel_s1;

  genvar ent;
  genvar sel_b;
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_sel_in
      localparam [TRK_W-1:0] ENT_IDX = ent;
      assign rsel_sel_in[ent*SEL_W+:SEL_W] = {info_i[ent*INFO_W+:INFO_W], ENT_IDX};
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
  assign rsel_info_s1 = rsel_sel_s1[TRK_W+:INFO_W];

  always @* begin
    rsel_valid_s2_d = rsel_valid_s2_q;
    if (rsel_move_s1) begin
      rsel_valid_s2_d = 1'b1;
    end else if (rly_ready_i) begin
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
    end
  end

  // -------------------------------------------------------------------------
  // Entries with a relay in flight
  // -------------------------------------------------------------------------
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_busy
      localparam [TRK_W-1:0] ENT_IDX = ent;
      assign busy_o[ent] = rsel_oh_s1[ent] | (rsel_valid_s2_q & (rsel_idx_s2_q == ENT_IDX));
    end
  endgenerate

  assign rly_valid_o = rsel_valid_s2_q;
  assign rly_port_o  = rsel_info_s2_q[CCP_TXN_W+:CCP_PORT_W];
  assign rly_txnid_o = rsel_info_s2_q[0+:CCP_TXN_W];

  generate
    if (HID_PAD_W > 0) begin : g_hid_pad
      assign rly_hid_o = {{HID_PAD_W{1'b0}}, rsel_idx_s2_q};
    end else begin : g_hid
      assign rly_hid_o = rsel_idx_s2_q;
    end
  endgenerate

endmodule
