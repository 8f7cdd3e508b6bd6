// ehn_snp_col: collection state of every tracker entry (doc/units/snoop.rst).
// Per entry: active (snoops were issued and not all answered), Inv-Acks still expected (one
// bit per port), forward data still expected (with the forwarded port), relaying (with the
// requester's port and txnid) and acks received but not yet relayed (one bit per port).
// ld_* (the action's snoops) loads one entry. Events of one cycle: per port an INV_ACK
// (snp_rsp_*) and a forward done (fwd_done_*), and one relay taken (rly_take_i, one-hot).
// Each event has its own state bit, so events to one entry in one cycle never collide.
// done_o[k] pulses once when entry k is active and nothing is expected, left to relay or in
// the relay pipeline (rly_busy_i); the entry is then inactive and may be loaded again.
// An INV_ACK or forward done that is not expected, and any other opcode on snp_rsp, change
// nothing and pulse flt_illegal_o.
// Latency: an event in cycle t updates the state at the end of t; done_o and flt_illegal_o
// are registers (done_o[k] in t+2 after the last answer in t). Handshakes: events only.

module ehn_snp_col (
  clk,
  rst_n,
  ld_valid_i,
  ld_trk_i,
  ld_inv_i,
  ld_fwd_i,
  ld_fwd_port_i,
  ld_rly_i,
  ld_rly_info_i,
  snp_rsp_valid_i,
  snp_rsp_opcode_i,
  snp_rsp_trk_i,
  fwd_done_valid_i,
  fwd_done_trk_i,
  rly_req_o,
  rly_info_o,
  rly_take_i,
  rly_busy_i,
  done_o,
  flt_illegal_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam INFO_W = CCP_PORT_W + CCP_TXN_W;  // relay destination: {port, txnid}

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Load of one entry by an action with snoops (event)
  input wire ld_valid_i;
  input wire [TRK_W-1:0] ld_trk_i;
  input wire [N_CCP-1:0] ld_inv_i;  // ports sent an Inv
  input wire ld_fwd_i;  // a forward was sent
  input wire [CCP_PORT_W-1:0] ld_fwd_port_i;  // port sent the forward
  input wire ld_rly_i;  // relay each Inv-Ack to the requester
  input wire [INFO_W-1:0] ld_rly_info_i;  // requester's {port, txnid}
  // Answers from the client-to-home RSP intake, one per port (events)
  input wire [N_CCP-1:0] snp_rsp_valid_i;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] snp_rsp_opcode_i;
  input wire [N_CCP*TRK_W-1:0] snp_rsp_trk_i;
  // Forwarded line delivered, from direct transfer, per answering port (events)
  input wire [N_CCP-1:0] fwd_done_valid_i;
  input wire [N_CCP*TRK_W-1:0] fwd_done_trk_i;
  // Relay selection
  output wire [TRK_DEPTH-1:0] rly_req_o;  // entry has an Inv-Ack to relay
  output wire [TRK_DEPTH*INFO_W-1:0] rly_info_o;  // entry's relay destination
  input wire [TRK_DEPTH-1:0] rly_take_i;  // one-hot or zero: clear one relay of the entry
  input wire [TRK_DEPTH-1:0] rly_busy_i;  // entry has a relay in the relay pipeline
  // Collection finished (registered pulses) and illegal answers (registered event)
  output wire [TRK_DEPTH-1:0] done_o;
  output wire flt_illegal_o;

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
  wire [N_CCP*TRK_DEPTH-1:0] col_inv_dec;
  wire [N_CCP*TRK_DEPTH-1:0] col_fwd_dec;
  wire [          N_CCP-1:0] col_inv_ack;  // port n: a valid INV_ACK
  wire [          N_CCP-1:0] col_opc_bad;  // port n: a valid answer that is not INV_ACK

  genvar port;
  genvar ent;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_dec
      wire [CCP_RSP_OPC_W-1:0] rsp_opc = snp_rsp_opcode_i[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W];
      wire [        TRK_W-1:0] rsp_trk = snp_rsp_trk_i[port*TRK_W+:TRK_W];
      wire [        TRK_W-1:0] fwd_trk = fwd_done_trk_i[port*TRK_W+:TRK_W];

      // SNP_ACK answers a forward that found no line; no client behaviour produces it, so it
      // is reported and leaves the forward expected (the snoop timeout will catch the entry).
      assign col_inv_ack[port] = snp_rsp_valid_i[port] & (rsp_opc == RSPC_INV_ACK);
      assign col_opc_bad[port] = snp_rsp_valid_i[port] & (rsp_opc != RSPC_INV_ACK);

      for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
        localparam [TRK_W-1:0] ENT_IDX = ent;
        assign col_inv_dec[port*TRK_DEPTH+ent] = col_inv_ack[port] & (rsp_trk == ENT_IDX);
        assign col_fwd_dec[port*TRK_DEPTH+ent] = fwd_done_valid_i[port] & (fwd_trk == ENT_IDX);
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Per-entry state
  // -------------------------------------------------------------------------
  // Control state of all entries as flat vectors (also read by the bound checker); the next
  // values are computed per entry below. Port n of entry k is bit [k*N_CCP + n].
  reg  [      TRK_DEPTH-1:0] col_active_q;
  wire [      TRK_DEPTH-1:0] col_active_d;
  reg  [TRK_DEPTH*N_CCP-1:0] col_inv_q;  // Inv-Ack still expected from port n
  wire [TRK_DEPTH*N_CCP-1:0] col_inv_d;
  reg  [      TRK_DEPTH-1:0] col_fwd_q;  // forward data still expected
  wire [      TRK_DEPTH-1:0] col_fwd_d;
  reg  [      TRK_DEPTH-1:0] col_rly_en_q;  // Inv-Acks are relayed to the requester
  wire [      TRK_DEPTH-1:0] col_rly_en_d;
  reg  [TRK_DEPTH*N_CCP-1:0] col_rly_q;  // port n's Inv-Ack received, relay not yet taken
  wire [TRK_DEPTH*N_CCP-1:0] col_rly_d;
  wire [      TRK_DEPTH-1:0] col_done_d;
  wire [TRK_DEPTH*N_CCP-1:0] col_bad;  // port n's answer to entry k was not expected

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_active_q <= {TRK_DEPTH{1'b0}};
      col_inv_q    <= {(TRK_DEPTH * N_CCP) {1'b0}};
      col_fwd_q    <= {TRK_DEPTH{1'b0}};
      col_rly_en_q <= {TRK_DEPTH{1'b0}};
      col_rly_q    <= {(TRK_DEPTH * N_CCP) {1'b0}};
    end else begin
      col_active_q <= col_active_d;
      col_inv_q    <= col_inv_d;
      col_fwd_q    <= col_fwd_d;
      col_rly_en_q <= col_rly_en_d;
      col_rly_q    <= col_rly_d;
    end
  end

  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
      localparam [TRK_W-1:0] ENT_IDX = ent;

      wire                  active_q = col_active_q[ent];
      wire [     N_CCP-1:0] inv_q = col_inv_q[ent*N_CCP+:N_CCP];
      wire                  fwd_q = col_fwd_q[ent];
      wire                  rly_en_q = col_rly_en_q[ent];
      wire [     N_CCP-1:0] rly_q = col_rly_q[ent*N_CCP+:N_CCP];
      reg                   active_d;
      reg  [     N_CCP-1:0] inv_d;
      reg                   fwd_d;
      reg                   rly_en_d;
      reg  [     N_CCP-1:0] rly_d;
      reg  [CCP_PORT_W-1:0] fwd_port_q;
      reg  [    INFO_W-1:0] info_q;
      wire [     N_CCP-1:0] inv_hit;
      wire [     N_CCP-1:0] fwd_hit;
      wire [     N_CCP-1:0] fwd_exp;
      wire [     N_CCP-1:0] rly_first;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [     N_CCP-1:0] rly_above;  // the one-hot lowest bit is used
      /* verilator lint_on UNUSEDSIGNAL */
      wire                  fwd_ok;
      wire                  load;
      wire                  done_now;

      assign load = ld_valid_i & (ld_trk_i == ENT_IDX);

      for (port = 0; port < N_CCP; port = port + 1) begin : g_port
        localparam [CCP_PORT_W-1:0] PORT_IDX = port;
        assign inv_hit[port] = col_inv_dec[port*TRK_DEPTH+ent];
        assign fwd_hit[port] = col_fwd_dec[port*TRK_DEPTH+ent];
        // The one port whose forward done is expected, decoded from the stored port.
        assign fwd_exp[port] = fwd_q & (fwd_port_q == PORT_IDX);
      end

      assign fwd_ok = |(fwd_hit & fwd_exp);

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
      assign done_now = active_q & ~|inv_q & ~fwd_q & ~|rly_q & ~rly_busy_i[ent];

      always @* begin
        active_d = active_q;
        if (load) begin
          active_d = 1'b1;
        end else if (done_now) begin
          active_d = 1'b0;
        end
      end

      // An INV_ACK clears its port's bit; one that finds the bit clear changes nothing.
      always @* begin
        inv_d = inv_q & ~inv_hit;
        if (load) begin
          inv_d = ld_inv_i;
        end
      end

      always @* begin
        fwd_d = fwd_q & ~fwd_ok;
        if (load) begin
          fwd_d = ld_fwd_i;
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

      // A port's relay bit is set by its accepted INV_ACK and cleared when that relay is
      // taken; both never meet on one port (the ack bit is clear once the relay bit is set).
      always @* begin
        rly_d = rly_q | (inv_hit & inv_q & {N_CCP{rly_en_q}});
        if (rly_take_i[ent]) begin
          rly_d = rly_d & ~rly_first;
        end
        if (load) begin
          rly_d = {N_CCP{1'b0}};
        end
      end

      // Datapath: written by the load only; read while the entry is active.
      always @(posedge clk) begin
        if (load) begin
          fwd_port_q <= ld_fwd_port_i;
          info_q     <= ld_rly_info_i;
        end
      end

      assign col_active_d[ent]              = active_d;
      assign col_inv_d[ent*N_CCP+:N_CCP]    = inv_d;
      assign col_fwd_d[ent]                 = fwd_d;
      assign col_rly_en_d[ent]              = rly_en_d;
      assign col_rly_d[ent*N_CCP+:N_CCP]    = rly_d;
      assign col_done_d[ent]                = done_now;
      assign col_bad[ent*N_CCP+:N_CCP]      = (inv_hit & ~inv_q) | (fwd_hit & ~fwd_exp);
      assign rly_req_o[ent]                 = |rly_q;
      assign rly_info_o[ent*INFO_W+:INFO_W] = info_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Registered outputs
  // -------------------------------------------------------------------------
  reg  [TRK_DEPTH-1:0] col_done_q;
  reg                  col_flt_q;
  wire                 col_flt_d;

  // The OR over every entry and port is a balanced tree of clog2(TRK_DEPTH*N_CCP) levels
  // after the decode; the register cuts it from the fault collector.
  assign col_flt_d = |col_bad | |col_opc_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_done_q <= {TRK_DEPTH{1'b0}};
      col_flt_q  <= 1'b0;
    end else begin
      col_done_q <= col_done_d;
      col_flt_q  <= col_flt_d;
    end
  end

  assign done_o        = col_done_q;
  assign flt_illegal_o = col_flt_q;

endmodule
