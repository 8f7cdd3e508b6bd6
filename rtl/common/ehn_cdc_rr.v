// ehn_cdc_rr: request/response crossing between two asynchronous clocks, each side reset alone.
// Levels, each through ehn_sync: requester (src) to responder (dst) req, up, phase and a toggle
// that changes in every src edge; dst to src ack, up, mirror and out-of-reset. The words are
// registers of their source side, held while the other side reads them (SDC max-delay paths).
// Four-phase handshake: src raises req (word loaded) only while both sides are up and it sees
// ack low; dst offers it once, holds the offer until taken, answers into its word with ack high
// and drops ack once it sees req low; src takes the answer when it sees ack high with dst up.
// While src sees dst down it aborts a raised request (src_rsp_abort_o, zero data) and answers a
// new one at once, except while it sees dst out of reset and coming up: then a new one waits up
// to RR_WAIT_MAX src cycles. Dst resets down and comes up after four changes of the toggle
// between real samples: the last was made at the fourth src edge after the reset or later, when
// src had seen dst down, so dst never takes a request raised before src saw its last reset.
// Src resets down, waits for a real sample of dst's mirror low (its copy resets to 1), raises
// phase, waits for the mirror high, raises up; dst copies src's phase into the mirror only while
// it sees src down with nothing in flight and forces it low while it sees src up, so no earlier
// answer reaches src. Dst may take a request whose level is in its synchronizer at a src reset.
// Latency: req to dst_req_valid_o 2 to 3 dst_clk edges; ack to src_rsp_valid_o 3 to 4 src_clk
// edges; the next take 3 to 4 src_clk edges after the answer; dst up 4 to 5 src_clk cycles after
// its reset's release at 100/500 MHz. Handshakes: valid/ready on all four channels; one request
// at a time.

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
  // Link states of each side (the reset handshake)
  localparam [RR_ST_W-1:0] LK_WAIT_LOW = 2'd0;  // down, phase low: waits for the mirror low
  localparam [RR_ST_W-1:0] LK_WAIT_HIGH = 2'd1;  // down, phase high: waits for the mirror high
  localparam [RR_ST_W-1:0] LK_UP = 2'd2;  // up
  // Requester states
  localparam [RR_ST_W-1:0] SR_IDLE = 2'd0;  // no request; req low
  localparam [RR_ST_W-1:0] SR_REQ = 2'd1;  // req high, waiting for ack
  localparam [RR_ST_W-1:0] SR_RSP = 2'd2;  // answer held until taken; req low
  // Responder states
  localparam [RR_ST_W-1:0] DR_IDLE = 2'd0;  // ack low, no request in flight
  localparam [RR_ST_W-1:0] DR_OFFER = 2'd1;  // request offered, held until taken
  localparam [RR_ST_W-1:0] DR_BUSY = 2'd2;  // request taken, waiting for its response
  localparam [RR_ST_W-1:0] DR_ACK = 2'd3;  // ack high until req is seen low
  // Bits of the synchronizers
  localparam RR_SLV_W = 4;  // src to dst: req, up, phase, toggle
  localparam RR_DLV_W = 4;  // dst to src: ack, up, mirror, out of reset
  localparam RR_LV_HS = 0;  // req or ack
  localparam RR_LV_UP = 1;  // the other side is up
  localparam RR_LV_MIR = 2;  // dst to src: dst's mirror of src's phase
  localparam RR_LV_PH = 2;  // src to dst: src's phase
  localparam RR_LV_TGL = 3;  // src to dst: src's toggle (changes in each src edge)
  localparam RR_LV_RUN = 3;  // dst to src: dst is out of reset (up or coming up)
  // Reset values of the copies: up at 1 and the mirror at 1, so that only a real sample shows
  // the other side down or the mirror low.
  localparam [RR_SLV_W-1:0] RR_SLV_RST = 4'b0010;
  localparam [RR_DLV_W-1:0] RR_DLV_RST = 4'b1110;
  // Dst's link: down until it has seen src's toggle change RR_TGL_UP times between real samples
  // (the first is taken after the reset's assertion), so the last change counted was made at the
  // fourth src edge or later after the assertion, when src's copies all hold levels sampled after
  // it: src then saw dst down and aborted any raised request, in that edge or before.
  localparam RR_TGL_W = 3;
  localparam [RR_TGL_W-1:0] RR_TGL_UP = 3'd4;
  // Dst edges after its reset until the toggle's copy and its one-edge-old value are both real
  // samples (the copy shows its reset value up to the second edge).
  localparam RR_WARM_W = 2;
  localparam [RR_WARM_W-1:0] RR_WARM_DONE = 2'd3;
  // Src cycles a new request waits while src sees dst out of reset and coming up (dst is up
  // about five src cycles after src first sees it so, at 100/500 MHz) before it is answered with
  // an abort; while src sees dst in reset, or after those cycles, it is answered at once.
  localparam RR_WAIT_W = 4;
  localparam [RR_WAIT_W-1:0] RR_WAIT_MAX = 4'd12;

  // Levels between the domains, each a flop of its own domain
  reg                  rr_req_q;  // src: request raised
  reg                  rr_src_up_q;  // src: up
  reg                  rr_src_ph_q;  // src: phase
  reg                  rr_src_tgl_q;  // src: toggle
  reg                  rr_ack_q;  // dst: response word valid
  reg                  rr_dst_up_q;  // dst: up
  reg                  rr_dst_mir_q;  // dst: mirror of src's phase
  reg                  rr_dst_run_q;  // dst: out of reset
  // Their synchronized copies
  wire [ RR_DLV_W-1:0] rr_dlv_s;  // dst's levels in src_clk
  wire [ RR_SLV_W-1:0] rr_slv_s;  // src's levels in dst_clk
  // Responder's response word as the requester reads it while it sees ack high
  wire [    RSP_W-1:0] rr_dst_word_w;

  // -------------------------------------------------------------------------
  // Requester side (src_clk)
  // -------------------------------------------------------------------------
  reg  [  RR_ST_W-1:0] rr_src_lk_q;
  reg  [  RR_ST_W-1:0] rr_src_lk_d;
  reg  [  RR_ST_W-1:0] rr_src_st_q;
  reg  [  RR_ST_W-1:0] rr_src_st_d;
  reg                  rr_abort_q;
  reg                  rr_abort_d;
  reg  [    REQ_W-1:0] rr_req_word_q;
  reg  [    RSP_W-1:0] rr_rsp_word_q;
  reg  [RR_WAIT_W-1:0] rr_wait_q;  // src cycles dst has been seen coming up (saturating)
  wire                 rr_src_abort_now;  // a new request is answered at once with an abort
  wire                 rr_ack_s;
  wire                 rr_dst_up_s;
  wire                 rr_dst_mir_s;
  wire                 rr_dst_run_s;
  wire                 rr_src_take;  // request handshake
  wire                 rr_src_raise;  // the take raises req (dst seen up)
  wire                 rr_src_ans;  // the raised request is answered (response or abort)
  wire                 rr_rsp_load;  // the response word is loaded
  wire [    RSP_W-1:0] rr_rsp_word_d;

  ehn_sync #(
    .WIDTH    (RR_DLV_W),
    .RESET_VAL(RR_DLV_RST)
  ) u_ack_sync (
    .clk  (src_clk),
    .rst_n(src_rst_n),
    .d_i  ({rr_dst_run_q, rr_dst_mir_q, rr_dst_up_q, rr_ack_q}),
    .q_o  (rr_dlv_s)
  );

  assign rr_ack_s     = rr_dlv_s[RR_LV_HS];
  assign rr_dst_up_s  = rr_dlv_s[RR_LV_UP];
  assign rr_dst_mir_s = rr_dlv_s[RR_LV_MIR];
  assign rr_dst_run_s = rr_dlv_s[RR_LV_RUN];

  // Reset handshake: the mirror low must be a real sample (the copy resets to 1); dst writes the
  // mirror high only while it sees this side down with nothing in flight, and forces it low
  // while it sees this side up, so the high that follows this side's phase high was written
  // after this reset, with no request of before the reset in flight.
  always @* begin
    rr_src_lk_d = rr_src_lk_q;
    case (rr_src_lk_q)
      LK_WAIT_LOW: begin
        if (!rr_dst_mir_s) begin
          rr_src_lk_d = LK_WAIT_HIGH;
        end
      end
      LK_WAIT_HIGH: begin
        if (rr_dst_mir_s) begin
          rr_src_lk_d = LK_UP;
        end
      end
      default: begin
        rr_src_lk_d = LK_UP;
      end
    endcase
  end

  // A request is raised only while both sides are up and ack is seen low; while dst is seen
  // down a request is answered with an abort (after the wait above). Each copy changes
  // monotonically between two changes of its level, so no mix of copies gives a false answer:
  // ack high with dst up is dst's answer to the raised request (ack was seen low before req
  // rose; a dst reset clears ack and up, whose copies may lag, but not dst's word), dst seen
  // down is a reset since req rose.
  assign rr_src_abort_now = !rr_dst_up_s && (!rr_dst_run_s || (rr_wait_q == RR_WAIT_MAX));
  assign src_req_ready_o = (rr_src_st_q == SR_IDLE) &&
                           (rr_src_abort_now ||
                            (rr_dst_up_s && (rr_src_lk_q == LK_UP) && !rr_ack_s));
  assign rr_src_take = src_req_valid_i && src_req_ready_o;
  assign rr_src_raise = rr_src_take && rr_dst_up_s;
  assign rr_src_ans = (rr_src_st_q == SR_REQ) && (rr_ack_s || !rr_dst_up_s);

  always @* begin
    rr_src_st_d = rr_src_st_q;
    rr_abort_d  = rr_abort_q;
    case (rr_src_st_q)
      SR_IDLE: begin
        if (rr_src_take) begin
          rr_src_st_d = rr_dst_up_s ? SR_REQ : SR_RSP;
          rr_abort_d  = !rr_dst_up_s;
        end
      end
      SR_REQ: begin
        if (rr_src_ans) begin
          rr_src_st_d = SR_RSP;
          rr_abort_d  = !rr_dst_up_s;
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

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      rr_src_lk_q  <= LK_WAIT_LOW;
      rr_src_st_q  <= SR_IDLE;
      rr_abort_q   <= 1'b0;
      rr_req_q     <= 1'b0;
      rr_src_up_q  <= 1'b0;
      rr_src_ph_q  <= 1'b0;
      rr_src_tgl_q <= 1'b0;
      rr_wait_q    <= {RR_WAIT_W{1'b0}};
    end else begin
      rr_src_lk_q  <= rr_src_lk_d;
      rr_src_st_q  <= rr_src_st_d;
      rr_abort_q   <= rr_abort_d;
      rr_req_q     <= (rr_src_st_d == SR_REQ);
      rr_src_up_q  <= (rr_src_lk_d == LK_UP);
      rr_src_ph_q  <= (rr_src_lk_d != LK_WAIT_LOW);
      rr_src_tgl_q <= !rr_src_tgl_q;
      if (rr_dst_up_s || !rr_dst_run_s) begin
        rr_wait_q <= {RR_WAIT_W{1'b0}};
      end else if (rr_wait_q != RR_WAIT_MAX) begin
        rr_wait_q <= rr_wait_q + {{(RR_WAIT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Request word: loaded when req rises, held until the next rise (which needs ack seen low).
  always @(posedge src_clk) begin
    if (rr_src_raise) begin
      rr_req_word_q <= src_req_data_i;
    end
  end

  // Response word: dst's word for a response, zero for an abort.
  assign rr_rsp_word_d = rr_dst_up_s ? rr_dst_word_w : {RSP_W{1'b0}};
  assign rr_rsp_load   = rr_src_ans || (rr_src_take && !rr_dst_up_s);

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
  reg  [  RR_ST_W-1:0] rr_dst_lk_q;
  reg  [  RR_ST_W-1:0] rr_dst_lk_d;
  reg  [  RR_ST_W-1:0] rr_dst_st_q;
  reg  [  RR_ST_W-1:0] rr_dst_st_d;
  reg  [    RSP_W-1:0] rr_dst_word_q;
  reg                  rr_dst_mir_d;
  wire                 rr_req_s;
  wire                 rr_src_up_s;
  wire                 rr_src_ph_s;
  wire                 rr_src_tgl_s;
  reg                  rr_dst_tgl_last_q;  // src's toggle as seen one dst edge before
  reg  [ RR_TGL_W-1:0] rr_dst_tgl_q;  // changes of the toggle seen since the reset
  reg  [RR_WARM_W-1:0] rr_dst_warm_q;  // dst edges since the reset (saturating)
  wire [ RR_TGL_W-1:0] rr_dst_tgl_d;
  wire                 rr_dst_offer;  // a request is seen from an up requester, dst up and idle
  wire                 rr_dst_take;
  wire                 rr_dst_ans;
  wire                 rr_dst_quiet;  // nothing in flight, src seen down: mirror its phase

  ehn_sync #(
    .WIDTH    (RR_SLV_W),
    .RESET_VAL(RR_SLV_RST)
  ) u_req_sync (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d_i  ({rr_src_tgl_q, rr_src_ph_q, rr_src_up_q, rr_req_q}),
    .q_o  (rr_slv_s)
  );

  assign rr_req_s = rr_slv_s[RR_LV_HS];
  assign rr_src_up_s = rr_slv_s[RR_LV_UP];
  assign rr_src_ph_s = rr_slv_s[RR_LV_PH];
  assign rr_src_tgl_s = rr_slv_s[RR_LV_TGL];

  // Link: up once RR_TGL_UP changes of src's toggle are seen (src then aborted its raised
  // request and sees this side down until it sees up rise).
  assign rr_dst_tgl_d = rr_dst_tgl_q + {{(RR_TGL_W - 1) {1'b0}},
                                        (rr_dst_warm_q == RR_WARM_DONE) &&
                                        (rr_src_tgl_s != rr_dst_tgl_last_q)};

  always @* begin
    rr_dst_lk_d = rr_dst_lk_q;
    if (rr_dst_tgl_q == RR_TGL_UP) begin
      rr_dst_lk_d = LK_UP;
    end
  end

  assign rr_dst_offer    = (rr_dst_st_q == DR_IDLE) && (rr_dst_lk_q == LK_UP) &&
                           rr_src_up_s && rr_req_s;
  assign dst_req_valid_o = rr_dst_offer || (rr_dst_st_q == DR_OFFER);
  assign rr_dst_take = dst_req_valid_o && dst_req_ready_i;
  assign dst_rsp_ready_o = (rr_dst_st_q == DR_BUSY);
  assign rr_dst_ans = dst_rsp_valid_i && dst_rsp_ready_o;
  assign rr_dst_quiet = (rr_dst_st_q == DR_IDLE) && !rr_src_up_s;

  always @* begin
    rr_dst_st_d = rr_dst_st_q;
    case (rr_dst_st_q)
      DR_IDLE: begin
        if (rr_dst_take) begin
          rr_dst_st_d = DR_BUSY;
        end else if (rr_dst_offer) begin
          rr_dst_st_d = DR_OFFER;
        end
      end
      DR_OFFER: begin
        if (rr_dst_take) begin
          rr_dst_st_d = DR_BUSY;
        end
      end
      DR_BUSY: begin
        if (rr_dst_ans) begin
          rr_dst_st_d = DR_ACK;
        end
      end
      default: begin
        // DR_ACK
        if (!rr_req_s) begin
          rr_dst_st_d = DR_IDLE;
        end
      end
    endcase
  end

  // Mirror: low while src is seen up; src's phase while src is seen down and nothing is in
  // flight; held while a request is in flight (so src sees it high only once no answer of an
  // earlier request can reach it).
  always @* begin
    rr_dst_mir_d = rr_dst_mir_q;
    if (rr_src_up_s) begin
      rr_dst_mir_d = 1'b0;
    end else if (rr_dst_quiet) begin
      rr_dst_mir_d = rr_src_ph_s;
    end
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      rr_dst_lk_q       <= LK_WAIT_LOW;
      rr_dst_st_q       <= DR_IDLE;
      rr_ack_q          <= 1'b0;
      rr_dst_up_q       <= 1'b0;
      rr_dst_mir_q      <= 1'b0;
      rr_dst_run_q      <= 1'b0;
      rr_dst_tgl_q      <= {RR_TGL_W{1'b0}};
      rr_dst_tgl_last_q <= 1'b0;
      rr_dst_warm_q     <= {RR_WARM_W{1'b0}};
    end else begin
      rr_dst_lk_q       <= rr_dst_lk_d;
      rr_dst_st_q       <= rr_dst_st_d;
      rr_ack_q          <= (rr_dst_st_d == DR_ACK);
      rr_dst_up_q       <= (rr_dst_lk_d == LK_UP);
      rr_dst_mir_q      <= rr_dst_mir_d;
      rr_dst_run_q      <= 1'b1;
      rr_dst_tgl_last_q <= rr_src_tgl_s;
      if (rr_dst_warm_q != RR_WARM_DONE) begin
        rr_dst_warm_q <= rr_dst_warm_q + {{(RR_WARM_W - 1) {1'b0}}, 1'b1};
      end
      if (rr_dst_tgl_q != RR_TGL_UP) begin
        rr_dst_tgl_q <= rr_dst_tgl_d;
      end
    end
  end

  // Response word: loaded with ack's rise, held until the next answer (which needs a new req).
  always @(posedge dst_clk) begin
    if (rr_dst_ans) begin
      rr_dst_word_q <= dst_rsp_data_i;
    end
  end

  // The words cross unsynchronized: each is stable from before its level announces it until
  // the other side has answered (neither word register is reset).
  assign dst_req_data_o = rr_req_word_q;
  assign rr_dst_word_w  = rr_dst_word_q;

endmodule
