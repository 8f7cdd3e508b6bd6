// ehn_cdc_rr: request/response crossing between two asynchronous clocks, each side reset alone.
// Four-phase handshake: the requester (src) loads a request word and raises req; the responder
// (dst) takes the word once, answers into its response word and raises ack; the requester takes
// the response and drops req; the responder drops ack. req, ack, the responder's abort flag and
// each side's alive flag are the only synchronized signals (ehn_sync); each word is a register
// of its source side that does not change while the other side may read it (a max-delay path
// in the SDC, not a false path). The requester takes an answer only from synchronized copies
// that agree on two consecutive src_clk edges, so it never mixes levels of two responder states.
// Each side resets only with its own reset. The responder resets into its answering state (ack
// high, abort response) with its alive flag low, and raises the flag only once it has seen the
// requester's alive flag low, so a reset of any length is seen by the requester; it leaves the
// answering state once it sees req low and the requester alive. The requester drops its alive
// flag while it sees the responder not alive (aborting a raised request, answering a new one at
// once with src_rsp_abort_o and zero data) and raises it once it sees ack high with the
// responder alive. So a request is taken at most once, never one raised across a responder
// reset, and no response is taken for a later request (doc/units/register_block.rst).
// Latency: req to dst_req_valid_o two to three dst_clk edges; ack to src_rsp_valid_o three to
// four src_clk edges. Handshakes: valid/ready on all four channels; one request at a time.

module ehn_cdc_rr #(
  parameter REQ_W = 8,
  parameter RSP_W = 8
) (
  // Requester domain
  input  wire             src_clk,
  input  wire             src_rst_n,
  input  wire             src_req_valid_i,
  output wire             src_req_ready_o,
  input  wire [REQ_W-1:0] src_req_data_i,
  output wire             src_rsp_valid_o,
  input  wire             src_rsp_ready_i,
  output wire [RSP_W-1:0] src_rsp_data_o,
  output wire             src_rsp_abort_o,  // answered without the responder (zero data)
  // Responder domain
  input  wire             dst_clk,
  input  wire             dst_rst_n,
  output wire             dst_req_valid_o,
  input  wire             dst_req_ready_i,
  output wire [REQ_W-1:0] dst_req_data_o,
  input  wire             dst_rsp_valid_i,
  output wire             dst_rsp_ready_o,
  input  wire [RSP_W-1:0] dst_rsp_data_i
);

  generate
    if (REQ_W < 1 || RSP_W < 1) begin : g_bad_width
      $error("ehn_cdc_rr: REQ_W and RSP_W must be at least 1");
    end
  endgenerate

  localparam RR_ST_W = 2;
  // Requester states
  localparam [RR_ST_W-1:0] SR_IDLE = 2'd0;  // no request; req low
  localparam [RR_ST_W-1:0] SR_REQ = 2'd1;  // req high, waiting for ack
  localparam [RR_ST_W-1:0] SR_RSP = 2'd2;  // response held until taken; req low
  // Responder states
  localparam [RR_ST_W-1:0] DR_IDLE = 2'd0;  // ack low, waiting for req
  localparam [RR_ST_W-1:0] DR_BUSY = 2'd1;  // request taken, waiting for its response
  localparam [RR_ST_W-1:0] DR_ACK = 2'd2;  // ack high until req low and the requester alive

  // Levels between the domains, each a register of its own domain
  reg                rr_req_q;  // requester: request raised
  reg                rr_src_alive_q;  // requester: saw ack high since its reset
  reg                rr_ack_q;  // responder: response word valid
  reg                rr_dst_alive_q;  // responder: out of reset, seen by the requester
  reg                rr_dst_abort_q;  // responder: its answer is an abort
  // Their synchronized copies
  wire               rr_ack_s;  // in src_clk; 0 at the requester's reset
  wire               rr_dst_alive_s;  // in src_clk; 1 at the requester's reset
  wire               rr_dst_abort_s;  // in src_clk; 0 at the requester's reset
  wire               rr_req_s;  // in dst_clk; 1 at the responder's reset
  wire               rr_src_alive_s;  // in dst_clk; 1 at the responder's reset
  // Responder's response word as the requester reads it while it sees ack high
  wire [  RSP_W-1:0] rr_dst_word_w;

  // -------------------------------------------------------------------------
  // Requester side (src_clk)
  // -------------------------------------------------------------------------
  reg  [RR_ST_W-1:0] rr_src_st_q;
  reg  [RR_ST_W-1:0] rr_src_st_d;
  reg                rr_abort_q;
  reg                rr_abort_d;
  reg  [  REQ_W-1:0] rr_req_word_q;
  reg  [  RSP_W-1:0] rr_rsp_word_q;
  reg  [        2:0] rr_lvl_q;  // the synchronized levels one src_clk edge before
  wire [        2:0] rr_lvl_s;
  wire               rr_lvl_same;  // the synchronized levels agree on two edges
  wire               rr_src_take;  // request handshake
  wire               rr_src_ans;  // the response (or an abort) is captured
  wire               rr_src_ok;  // the responder's answer is a real response
  wire               rr_rsp_load;  // the response word is loaded (answer or abort at take)
  wire               rr_req_d;
  wire               rr_src_alive_d;

  ehn_sync #(
    .WIDTH    (3),
    .RESET_VAL(3'b100)
  ) u_ack_sync (
    .clk  (src_clk),
    .rst_n(src_rst_n),
    .d_i  ({rr_dst_alive_q, rr_dst_abort_q, rr_ack_q}),
    .q_o  ({rr_dst_alive_s, rr_dst_abort_s, rr_ack_s})
  );

  // The three levels may change in one responder edge (its reset sets abort and ack and
  // clears alive at once; an answer raises ack and clears abort); their copies can then differ
  // for one src_clk edge, each showing the old or the new level. An answer is taken only from
  // copies equal on two consecutive edges: all old or all new, never a mix.
  assign rr_lvl_s = {rr_dst_alive_s, rr_dst_abort_s, rr_ack_s};
  assign rr_lvl_same = (rr_lvl_s == rr_lvl_q);

  // A request is taken only while the responder's last answer is over (ack low) and this side
  // is alive; or at once, to be aborted, while the responder is not alive. A response is good
  // only from an alive responder that shows ack high and no abort, on agreeing copies.
  assign src_req_ready_o = (rr_src_st_q == SR_IDLE) &&
                           (!rr_dst_alive_s || (rr_src_alive_q && !rr_ack_s));
  assign rr_src_take = src_req_valid_i && src_req_ready_o;
  assign rr_src_ans = (rr_src_st_q == SR_REQ) && rr_lvl_same && (rr_ack_s || !rr_dst_alive_s);
  assign rr_src_ok = rr_ack_s && rr_dst_alive_s && !rr_dst_abort_s;

  always @* begin
    rr_src_st_d = rr_src_st_q;
    rr_abort_d  = rr_abort_q;
    case (rr_src_st_q)
      SR_IDLE: begin
        if (rr_src_take) begin
          rr_src_st_d = rr_dst_alive_s ? SR_REQ : SR_RSP;
          rr_abort_d  = !rr_dst_alive_s;
        end
      end
      SR_REQ: begin
        if (rr_src_ans) begin
          rr_src_st_d = SR_RSP;
          rr_abort_d  = !rr_src_ok;
        end
      end
      default: begin
        // SR_RSP
        if (src_rsp_ready_i) begin
          rr_src_st_d = SR_IDLE;
        end
      end
    endcase
  end

  assign rr_req_d       = (rr_src_st_d == SR_REQ);
  // Alive drops while the responder is seen not alive (the responder waits for that low before
  // it raises its own flag) and rises once ack is seen high from an alive responder.
  assign rr_src_alive_d = rr_dst_alive_s && (rr_src_alive_q || rr_ack_s);

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      rr_src_st_q    <= SR_IDLE;
      rr_abort_q     <= 1'b0;
      rr_req_q       <= 1'b0;
      rr_src_alive_q <= 1'b0;
      rr_lvl_q       <= 3'b100;
    end else begin
      rr_src_st_q    <= rr_src_st_d;
      rr_abort_q     <= rr_abort_d;
      rr_req_q       <= rr_req_d;
      rr_src_alive_q <= rr_src_alive_d;
      rr_lvl_q       <= rr_lvl_s;
    end
  end

  // Request word: loaded by the take, held until the next take (which needs ack seen low).
  always @(posedge src_clk) begin
    if (rr_src_take) begin
      rr_req_word_q <= src_req_data_i;
    end
  end

  // Response word: the responder's word, or zero for an abort (also one answered at its take).
  wire [RSP_W-1:0] rr_rsp_word_d;

  assign rr_rsp_word_d = rr_src_ok ? rr_dst_word_w : {RSP_W{1'b0}};
  assign rr_rsp_load   = rr_src_ans || rr_src_take;

  always @(posedge src_clk) begin
    if (rr_rsp_load) begin
      rr_rsp_word_q <= rr_rsp_word_d;
    end
  end

  assign src_rsp_valid_o = (rr_src_st_q == SR_RSP);
  assign src_rsp_data_o  = rr_rsp_word_q;
  assign src_rsp_abort_o = rr_abort_q;

  // -------------------------------------------------------------------------
  // Responder side (dst_clk)
  // -------------------------------------------------------------------------
  reg  [RR_ST_W-1:0] rr_dst_st_q;
  reg  [RR_ST_W-1:0] rr_dst_st_d;
  reg                rr_dst_abort_d;
  reg  [  RSP_W-1:0] rr_dst_word_q;
  wire               rr_dst_take;
  wire               rr_dst_ans;
  wire               rr_ack_d;
  wire               rr_dst_alive_d;

  ehn_sync #(
    .WIDTH    (2),
    .RESET_VAL(2'b11)
  ) u_req_sync (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d_i  ({rr_src_alive_q, rr_req_q}),
    .q_o  ({rr_src_alive_s, rr_req_s})
  );

  assign dst_req_valid_o = (rr_dst_st_q == DR_IDLE) && rr_req_s && rr_src_alive_s;
  assign rr_dst_take     = dst_req_valid_o && dst_req_ready_i;
  assign dst_rsp_ready_o = (rr_dst_st_q == DR_BUSY);
  assign rr_dst_ans      = dst_rsp_valid_i && dst_rsp_ready_o;

  always @* begin
    rr_dst_st_d    = rr_dst_st_q;
    rr_dst_abort_d = rr_dst_abort_q;
    case (rr_dst_st_q)
      DR_IDLE: begin
        if (rr_dst_take) begin
          rr_dst_st_d = DR_BUSY;
        end else if (!rr_src_alive_s) begin
          // The requester is in reset: hold ack high until it is back and has seen it.
          rr_dst_st_d    = DR_ACK;
          rr_dst_abort_d = 1'b1;
        end
      end
      DR_BUSY: begin
        if (rr_dst_ans) begin
          rr_dst_st_d    = DR_ACK;
          rr_dst_abort_d = 1'b0;
        end
      end
      default: begin
        // DR_ACK
        if (rr_dst_alive_q && rr_src_alive_s && !rr_req_s) begin
          rr_dst_st_d = DR_IDLE;
        end
      end
    endcase
  end

  assign rr_ack_d       = (rr_dst_st_d == DR_ACK);
  // Alive rises only after a real sample of the requester's alive flag low (its synchronizer
  // resets to 1): the requester has then seen this side not alive, however short the reset.
  assign rr_dst_alive_d = rr_dst_alive_q || !rr_src_alive_s;

  // The responder resets into DR_ACK with an abort answer: whatever request was in flight is
  // answered with an abort, and none is taken until this side is alive again and req has been
  // seen low with the requester alive.
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      rr_dst_st_q    <= DR_ACK;
      rr_dst_abort_q <= 1'b1;
      rr_ack_q       <= 1'b1;
      rr_dst_alive_q <= 1'b0;
    end else begin
      rr_dst_st_q    <= rr_dst_st_d;
      rr_dst_abort_q <= rr_dst_abort_d;
      rr_ack_q       <= rr_ack_d;
      rr_dst_alive_q <= rr_dst_alive_d;
    end
  end

  // Response word: loaded with ack's rise, held while ack is high.
  always @(posedge dst_clk) begin
    if (rr_dst_ans) begin
      rr_dst_word_q <= dst_rsp_data_i;
    end
  end

  // The words cross unsynchronized: each is stable from before its level announces it until
  // the other side has answered (a responder reset leaves the response word as it was).
  assign dst_req_data_o = rr_req_word_q;
  assign rr_dst_word_w  = rr_dst_word_q;

endmodule
