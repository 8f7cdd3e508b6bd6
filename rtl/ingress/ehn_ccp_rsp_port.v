// ehn_ccp_rsp_port: home-to-client RSP output of one coherent port.
// Three CCP_HRSP_Q_DEPTH-entry queues, one per source: the tracker's responses, the relayed
// Inv-Acks and the ingress responses (RETRY, CREDIT, ERR). A round-robin arbiter over the
// three queue heads drives the link; while the link stalls the grant is held (registered hold
// flag and grant), so valid and payload do not change until the transfer. A tracker head
// RSPH_ERR is offered only after every relay that was in the relay queue in the cycle it
// became the head has left (at most CCP_HRSP_Q_DEPTH relay transfers), so no Inv-Ack queued
// before it follows it; every other head is offered at once. The even parity bit over
// {opcode, txnid, hid, grant, ack_cnt} is generated after the merge.
// trk_pop_o pulses, registered, when a tracker response leaves (a response credit returns);
// rly_pop_o likewise for a relayed Inv-Ack (a relay credit returns to the snoop unit).
// Each queue's ready is its registered "not full"; a writer offers only while it is high;
// irsp_empty_o is the ingress queue's registered "empty".
// Latency: written in cycle t, on the link from t+1 when the merge picks it; an RSPH_ERR
// from the cycle after the last relay ahead of it left, if that is later.
// Handshakes: the three inputs and the link are valid/ready; trk_pop_o, rly_pop_o are events.

module ehn_ccp_rsp_port (
  clk,
  rst_n,
  trk_valid_i,
  trk_ready_o,
  trk_data_i,
  trk_pop_o,
  rly_pop_o,
  rly_valid_i,
  rly_ready_o,
  rly_data_i,
  irsp_valid_i,
  irsp_ready_o,
  irsp_room2_o,
  irsp_empty_o,
  irsp_data_i,
  hrsp_valid_o,
  hrsp_ready_i,
  hrsp_data_o,
  hrsp_par_o
);

  `include "ehn_defs.vh"

  // Queue entry and link payload: {opcode, txnid, hid, grant, ack_cnt}
  localparam HRSP_W = CCP_RSP_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W;
  localparam CNT_W = $clog2(CCP_HRSP_Q_DEPTH + 1);
  localparam [CNT_W-1:0] ROOM2_MAX = CCP_HRSP_Q_DEPTH - 2;  // count with two entries free
  localparam N_SRC = 3;
  localparam SRC_TRK = 0;
  localparam SRC_RLY = 1;
  localparam SRC_ING = 2;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Tracker response to this port
  input wire trk_valid_i;
  output wire trk_ready_o;
  input wire [HRSP_W-1:0] trk_data_i;
  output wire trk_pop_o;  // registered: a tracker response left the queue
  output wire rly_pop_o;  // registered: a relayed Inv-Ack left the queue
  // Relayed Inv-Ack to this port
  input wire rly_valid_i;
  output wire rly_ready_o;
  input wire [HRSP_W-1:0] rly_data_i;
  // Ingress response to this port
  input wire irsp_valid_i;
  output wire irsp_ready_o;
  output wire irsp_room2_o;  // at least two entries free
  output wire irsp_empty_o;  // no entry held
  input wire [HRSP_W-1:0] irsp_data_i;
  // RSP link, home to client
  output wire hrsp_valid_o;
  input wire hrsp_ready_i;
  output reg [HRSP_W-1:0] hrsp_data_o;
  output wire hrsp_par_o;

  // -------------------------------------------------------------------------
  // Source queues
  // -------------------------------------------------------------------------
  wire [       N_SRC-1:0] rspp_head_valid;
  wire [       N_SRC-1:0] rspp_head_pop;
  wire [N_SRC*HRSP_W-1:0] rspp_head_data;
  wire [       CNT_W-1:0] rspp_trk_count;
  wire [       CNT_W-1:0] rspp_rly_count;
  wire [       CNT_W-1:0] rspp_ing_count;

  ehn_fifo #(
    .WIDTH(HRSP_W),
    .DEPTH(CCP_HRSP_Q_DEPTH)
  ) u_trk_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (trk_valid_i),
    .in_ready_o (trk_ready_o),
    .in_data_i  (trk_data_i),
    .out_valid_o(rspp_head_valid[SRC_TRK]),
    .out_ready_i(rspp_head_pop[SRC_TRK]),
    .out_data_o (rspp_head_data[SRC_TRK*HRSP_W+:HRSP_W]),
    .count_o    (rspp_trk_count)
  );

  ehn_fifo #(
    .WIDTH(HRSP_W),
    .DEPTH(CCP_HRSP_Q_DEPTH)
  ) u_rly_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rly_valid_i),
    .in_ready_o (rly_ready_o),
    .in_data_i  (rly_data_i),
    .out_valid_o(rspp_head_valid[SRC_RLY]),
    .out_ready_i(rspp_head_pop[SRC_RLY]),
    .out_data_o (rspp_head_data[SRC_RLY*HRSP_W+:HRSP_W]),
    .count_o    (rspp_rly_count)
  );

  ehn_fifo #(
    .WIDTH(HRSP_W),
    .DEPTH(CCP_HRSP_Q_DEPTH)
  ) u_ing_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (irsp_valid_i),
    .in_ready_o (irsp_ready_o),
    .in_data_i  (irsp_data_i),
    .out_valid_o(rspp_head_valid[SRC_ING]),
    .out_ready_i(rspp_head_pop[SRC_ING]),
    .out_data_o (rspp_head_data[SRC_ING*HRSP_W+:HRSP_W]),
    .count_o    (rspp_ing_count)
  );

  assign irsp_room2_o = rspp_ing_count <= ROOM2_MAX;
  assign irsp_empty_o = rspp_ing_count == {CNT_W{1'b0}};

  wire rspp_unused_count;
  assign rspp_unused_count = ^rspp_trk_count;

  // -------------------------------------------------------------------------
  // RSPH_ERR hold: relays ahead of the tracker head
  // -------------------------------------------------------------------------
  // The snoop unit writes every Inv-Ack it relays for a request into the relay queue at least
  // one cycle before the request's RSPH_ERR can be the tracker head, and relays none after
  // deciding on the RSPH_ERR, so the relays in the queue in the cycle the RSPH_ERR becomes the
  // head hold every one of its txnid still to be sent. In that cycle the relays ahead are the
  // relay queue's registered count; later, that count less the relays that left since. The
  // queue is first in, first out, so a relay that leaves while any are ahead is one of them,
  // and relays written from that cycle on are behind the head and never counted.
  reg              rspp_trk_new_q;  // the tracker head, if any, became the head this cycle
  wire             rspp_trk_new_d;
  reg  [CNT_W-1:0] rspp_rly_ahead_q;  // relays ahead of the tracker head, after its first cycle
  reg  [CNT_W-1:0] rspp_rly_ahead_d;
  wire [CNT_W-1:0] rspp_rly_ahead;  // relays ahead of the tracker head, this cycle
  wire             rspp_trk_err;  // the tracker head is RSPH_ERR
  wire             rspp_trk_wait;  // the tracker head is held back from the merge

  // The next head, if any, is a new one when the queue is empty or its head leaves now.
  assign rspp_trk_new_d = ~rspp_head_valid[SRC_TRK] | rspp_head_pop[SRC_TRK];
  assign rspp_rly_ahead = rspp_trk_new_q ? rspp_rly_count : rspp_rly_ahead_q;

  always @* begin
    rspp_rly_ahead_d = rspp_rly_ahead;
    if (rspp_head_pop[SRC_RLY] && (rspp_rly_ahead != {CNT_W{1'b0}})) begin
      rspp_rly_ahead_d = rspp_rly_ahead - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rspp_trk_new_q   <= 1'b1;
      rspp_rly_ahead_q <= {CNT_W{1'b0}};
    end else begin
      rspp_trk_new_q   <= rspp_trk_new_d;
      rspp_rly_ahead_q <= rspp_rly_ahead_d;
    end
  end

  // Timing: rspp_trk_wait depends on registers only, through a few gate levels, so the
  // arbiter's requests arrive only that much later: the head's opcode is the tracker queue's
  // read select (AND-OR of the one-hot read pointer and the entry registers) and a 3-bit
  // compare with a constant, in parallel with a 2:1 select of two registered counts and a
  // 3-input OR; one AND joins them. The grant reaches the count only through a 3-bit
  // decrement, as it reaches the queues' own counts. Only an RSPH_ERR is held; once offered
  // it stays offered (the count only falls while it is the head), so a held grant is never
  // withdrawn.
  assign rspp_trk_err  = rspp_head_data[SRC_TRK*HRSP_W+HRSP_W-1-:CCP_RSP_OPC_W] == RSPH_ERR;
  assign rspp_trk_wait = rspp_trk_err & (|rspp_rly_ahead);

  // -------------------------------------------------------------------------
  // Merge: round robin over the queue heads, grant held while the link stalls
  // -------------------------------------------------------------------------
  reg              rspp_hold_q;
  reg  [N_SRC-1:0] rspp_hold_gnt_q;
  wire [N_SRC-1:0] rspp_offer;  // queue heads offered to the merge
  wire [N_SRC-1:0] rspp_req;
  wire [N_SRC-1:0] rspp_gnt;
  wire [      1:0] rspp_gnt_idx;
  wire             rspp_xfer;

  assign rspp_offer[SRC_TRK] = rspp_head_valid[SRC_TRK] & ~rspp_trk_wait;
  assign rspp_offer[SRC_RLY] = rspp_head_valid[SRC_RLY];
  assign rspp_offer[SRC_ING] = rspp_head_valid[SRC_ING];

  // A queue head stays until popped, so the held grant keeps its request.
  assign rspp_req            = rspp_hold_q ? rspp_hold_gnt_q : rspp_offer;
  assign hrsp_valid_o        = |rspp_req;
  assign rspp_xfer           = hrsp_valid_o & hrsp_ready_i;

  ehn_rr_arb #(
    .N(N_SRC)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (rspp_req),
    .take_i   (rspp_xfer),
    .gnt_o    (rspp_gnt),
    .gnt_idx_o(rspp_gnt_idx)
  );

  wire rspp_unused_idx;
  assign rspp_unused_idx = ^rspp_gnt_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rspp_hold_q <= 1'b0;
    end else begin
      rspp_hold_q <= hrsp_valid_o & ~hrsp_ready_i;
    end
  end

  always @(posedge clk) begin
    if (hrsp_valid_o & ~hrsp_ready_i) begin
      rspp_hold_gnt_q <= rspp_gnt;
    end
  end

  assign rspp_head_pop = rspp_gnt & {N_SRC{rspp_xfer}};

  // Payload: AND-OR over the one-hot grant.
  integer src_i;
  always @* begin
    hrsp_data_o = {HRSP_W{1'b0}};
    for (src_i = 0; src_i < N_SRC; src_i = src_i + 1) begin
      hrsp_data_o = hrsp_data_o | ({HRSP_W{rspp_gnt[src_i]}} &
                    rspp_head_data[src_i*HRSP_W +: HRSP_W]);
    end
  end

  ehn_parity #(
    .WIDTH(HRSP_W)
  ) u_par (
    .data_i(hrsp_data_o),
    .par_o (hrsp_par_o)
  );

  // -------------------------------------------------------------------------
  // Credit returns: to the tracker and to the snoop unit's relays (registered pulses)
  // -------------------------------------------------------------------------
  reg rspp_trk_pop_q;
  reg rspp_rly_pop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rspp_trk_pop_q <= 1'b0;
      rspp_rly_pop_q <= 1'b0;
    end else begin
      rspp_trk_pop_q <= rspp_head_pop[SRC_TRK];
      rspp_rly_pop_q <= rspp_head_pop[SRC_RLY];
    end
  end

  assign trk_pop_o = rspp_trk_pop_q;
  assign rly_pop_o = rspp_rly_pop_q;

endmodule
