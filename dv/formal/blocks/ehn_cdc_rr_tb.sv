// ehn_cdc_rr_tb: Verilator random bench of the request/response crossing ehn_cdc_rr, at the
// register block's widths (49-bit request, 33-bit response), on two asynchronous clocks, with
// the synchronizers replaced by ehn_sync_rand_sim.v (a changed level resolves old or new at
// random, each bit on its own). Written from Common cells, ehn_cdc_rr, and Register block,
// The crossing and What each reset alone does, without the crossing's internals.
// Clocks (+group=0): 100 and 500 MHz, each period within 0.5 % of its figure, jitter up to
// 2 % of each half period, random phases; (+group=1): each period 1 to 16 ns, any ratio,
// jitter up to 8 %. Resets: each side alone at random times, at least two cycles of its own
// clock, the APB side's also at least three core cycles, released just after an edge of its
// own clock (synchronized release). Stimulus: random valid/ready on all four channels, with
// bounded stalls; the responder answers each request it takes once, after a random delay.
// Checks: ehn_cdc_rr_chk on each interface, and the scoreboard below ("CHECK sb_*").
// Options: +verilator+seed+N, +group=G, +cycles=N (core or APB cycles, the first reached),
// +trace (events), +sync_trace (each synchronizer pick). Ends with "cycles done" or an error.
// Run by make formal-cdc-sim (Verilator --binary --assert --timing).

module ehn_cdc_rr_tb;
  localparam REQ_W = 49;
  localparam RSP_W = 33;
  localparam TAG_W = 16;
  localparam NTAG = 1 << TAG_W;
  localparam CNT_W = 16;
  localparam REQ_PAY = REQ_W - TAG_W;
  localparam RSP_PAY = RSP_W - TAG_W;
  // Src-side edges after a core reset's assertion before the APB side can have seen it (a
  // two-flop synchronizer shows a change after two edges at the earliest).
  localparam SEE_EDGES = 2;
  // Dst-side edges after an APB reset's assertion up to which the responder may still decide
  // to offer the dropped request on stale synchronized levels (two to three edges).
  localparam STALE_EDGES = 3;
  // Src-side edges after the responder's answer by which the APB side has seen the
  // acknowledge agree on two edges (the cycles table: 3 to 4 APB edges).
  localparam AGREE_EDGES = 4;
  // Src-side cycles of seeing the responder running but not yet up (out of reset, coming
  // back) after which a new request, which waits with src_req_ready_o low until then, is
  // answered with the abort (Common cells, ehn_cdc_rr, Ordering and Stalls: at most 12
  // src_clk cycles of seeing it so; Register block, What each reset alone does, Core reset,
  // APB idle: PSLVERR with PRDATA 0 after 12 APB cycles of that).
  localparam BACK_WAIT_EDGES = 12;

  // ---------------------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------------------
  integer group;
  integer run_cycles;
  reg trace;
  integer src_per;  // ps, a multiple of 4 (every edge at an even ps)
  integer dst_per;
  integer src_jit;  // ps, largest change of a half period
  integer dst_jit;
  integer src_phase;
  integer dst_phase;
  integer src_rst_gap;  // own cycles between resets (upper end of a uniform draw); 0: none
  integer dst_rst_gap;
  integer src_rst_long;  // extra reset length, own cycles, upper end
  integer dst_rst_long;
  integer p_offer;  // per cent per cycle
  integer p_src_ready;
  integer p_dst_ready;
  integer p_withdraw;  // per cent per stalled cycle; 0: the producer holds valid
  integer max_stall;  // cycles a ready may stay low while offered
  integer max_rsp_delay;  // responder's cycles from take to response
  reg req_held;
  reg [CNT_W-1:0] ans_max;
  reg [CNT_W-1:0] take_max;

  // ---------------------------------------------------------------------------------------
  // Clocks, resets, device
  // ---------------------------------------------------------------------------------------
  reg src_clk = 1'b0;
  reg dst_clk = 1'b0;
  reg src_rst_n = 1'b0;
  reg dst_rst_n = 1'b0;
  reg draining = 1'b0;

  reg src_req_valid;
  wire src_req_ready;
  reg [REQ_W-1:0] src_req_data;
  wire src_rsp_valid;
  reg src_rsp_ready;
  wire [RSP_W-1:0] src_rsp_data;
  wire src_rsp_abort;
  wire dst_req_valid;
  reg dst_req_ready;
  wire [REQ_W-1:0] dst_req_data;
  reg dst_rsp_valid;
  wire dst_rsp_ready;
  reg [RSP_W-1:0] dst_rsp_data;

  ehn_cdc_rr #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W)
  ) u_dut (
    .src_clk        (src_clk),
    .src_rst_n      (src_rst_n),
    .src_req_valid_i(src_req_valid),
    .src_req_ready_o(src_req_ready),
    .src_req_data_i (src_req_data),
    .src_rsp_valid_o(src_rsp_valid),
    .src_rsp_ready_i(src_rsp_ready),
    .src_rsp_data_o (src_rsp_data),
    .src_rsp_abort_o(src_rsp_abort),
    .dst_clk        (dst_clk),
    .dst_rst_n      (dst_rst_n),
    .dst_req_valid_o(dst_req_valid),
    .dst_req_ready_i(dst_req_ready),
    .dst_req_data_o (dst_req_data),
    .dst_rsp_valid_i(dst_rsp_valid),
    .dst_rsp_ready_o(dst_rsp_ready),
    .dst_rsp_data_i (dst_rsp_data)
  );

  ehn_cdc_rr_chk #(
    .REQ_W    (REQ_W),
    .RSP_W    (RSP_W),
    .RESPONDER(0),
    .CNT_W    (CNT_W)
  ) u_src_chk (
    .clk        (src_clk),
    .rst_n      (src_rst_n),
    .req_valid_i(src_req_valid),
    .req_ready_i(src_req_ready),
    .req_data_i (src_req_data),
    .rsp_valid_i(src_rsp_valid),
    .rsp_ready_i(src_rsp_ready),
    .rsp_data_i (src_rsp_data),
    .rsp_abort_i(src_rsp_abort),
    .req_held_i (req_held),
    .ans_max_i  (ans_max),
    .take_max_i (take_max)
  );

  ehn_cdc_rr_chk #(
    .REQ_W    (REQ_W),
    .RSP_W    (RSP_W),
    .RESPONDER(1),
    .CNT_W    (CNT_W)
  ) u_dst_chk (
    .clk        (dst_clk),
    .rst_n      (dst_rst_n),
    .req_valid_i(dst_req_valid),
    .req_ready_i(dst_req_ready),
    .req_data_i (dst_req_data),
    .rsp_valid_i(dst_rsp_valid),
    .rsp_ready_i(dst_rsp_ready),
    .rsp_data_i (dst_rsp_data),
    .rsp_abort_i(1'b0),
    .req_held_i (1'b1),
    .ans_max_i  ({CNT_W{1'b0}}),
    .take_max_i ({CNT_W{1'b0}})
  );

  // ---------------------------------------------------------------------------------------
  // Scoreboard state, per request tag (the request word's top TAG_W bits; each new offer of
  // the requester gets the next tag, and a response word carries the tag of its request in
  // its top TAG_W bits)
  // ---------------------------------------------------------------------------------------
  localparam [1:0] ST_NONE = 2'd0;  // not taken by the requester
  localparam [1:0] ST_OUT = 2'd1;  // taken, not yet answered
  localparam [1:0] ST_DONE = 2'd2;  // answer taken
  localparam [1:0] ST_DROP = 2'd3;  // dropped by an APB reset

  reg [REQ_W-1:0] sb_req_word[NTAG];
  reg [RSP_W-1:0] sb_rsp_word[NTAG];
  reg [1:0] sb_st[NTAG];
  reg sb_dst_taken[NTAG];
  reg sb_rsp_given[NTAG];
  reg sb_abort_ok[NTAG];  // an abort answer is allowed
  reg sb_no_take[NTAG];  // the responder must never take it
  reg sb_must_real[NTAG];  // the exception: answered whole
  reg sb_rst_after[NTAG];  // a core reset after its response
  integer sb_drop_edge[NTAG];  // dst edge count at the APB reset

  reg [TAG_W-1:0] next_tag;
  reg [TAG_W-1:0] cur_tag;  // the requester's outstanding request
  reg cur_valid;
  reg ans_seen;  // the outstanding request's answer is on offer
  reg [TAG_W-1:0] dst_tag;  // the request the responder environment holds
  reg dst_busy;
  reg dst_offer_seen;
  integer dst_offer_edge;
  integer src_edges;
  integer dst_edges;
  integer src_edges_since_core_rst;
  // The 12-cycle wait: src edges with the core side out of reset since the last core
  // reset's assertion; back_pending: a core reset since the responder's last take (the
  // requester may still see the responder coming back; it sees it running SEE_EDGES src
  // edges after the release at the earliest). An abort after the wait is allowed in group
  // any_ratio only: at the stated clocks the APB side sees the core side up about six to
  // eight APB cycles after the release (Register block, What each reset alone does), inside
  // the abort window, so no transfer waits 12 cycles of seeing it coming back.
  integer src_edges_since_core_rel;
  reg back_pending;

  // Abort window after a core reset: open from the assertion until the APB side must see the
  // core side alive again. Phase 1: SEE+2 src edges (the APB side sees the core side not
  // alive and drops its alive flag); phase 2: after the core reset's release, 4 dst edges
  // (the core side sees that flag low and raises its own); phase 3: 5 src edges out of APB
  // reset (the APB side sees the core side alive, agreed, and stops answering at once),
  // restarted by an APB reset. Each count is one edge more than the table's two to three.
  integer win_phase;  // 0: closed
  integer win_cnt;

  // The exception: after the responder's answer at exc_time, AGREE_EDGES src edges without
  // a core reset mean the APB side has seen the acknowledge agree.
  reg exc_active;
  reg [TAG_W-1:0] exc_tag;
  time exc_time;
  integer exc_cnt;

  // Counts for the summary
  integer n_req;
  integer n_real;
  integer n_abort;
  integer n_abort_at_once;  // answered without a take by the responder
  integer n_abort_taken;  // taken by the responder, then refused
  integer n_abort_refused;  // of those, answered by the responder before the abort
  integer n_real_after_rst;  // the exception: answered whole after a core reset
  integer n_drop;
  integer n_drop_taken;
  integer n_dst_take;
  integer n_src_rst;
  integer n_dst_rst;
  integer n_withdraw;

  task automatic sb_fail(input string name, input string msg, input [TAG_W-1:0] tag);
    $error("CHECK %0s: %0s (tag %0d, time %0t)", name, msg, tag, $time);
  endtask

  function automatic integer rnd(input integer lo, input integer hi);
    rnd = (hi <= lo) ? lo : lo + int'($urandom_range(32'(hi - lo), 0));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Settings from the seed
  // ---------------------------------------------------------------------------------------
  integer k;
  initial begin
    if (!$value$plusargs("group=%d", group)) group = 0;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 100000;
    trace = $test$plusargs("trace");
    if (group == 0) begin
      src_per = 10000 + 4 * rnd(-12, 12);
      dst_per = 2000 + 4 * rnd(-2, 2);
      src_jit = rnd(0, 100);
      dst_jit = rnd(0, 20);
    end else begin
      src_per = 4 * rnd(250, 4000);
      dst_per = 4 * rnd(250, 4000);
      src_jit = rnd(0, src_per / 25);
      dst_jit = rnd(0, dst_per / 25);
    end
    src_phase   = 2 * rnd(0, src_per / 2);
    dst_phase   = 2 * rnd(0, dst_per / 2);
    // Reset mixes: none, rare, frequent, storm; each side alone.
    k           = rnd(0, 3);
    src_rst_gap = (k == 0) ? 0 : (k == 1) ? 5000 : (k == 2) ? 400 : 40;
    k           = rnd(0, 3);
    dst_rst_gap = (k == 0) ? 0 : (k == 1) ? 25000 : (k == 2) ? 2000 : 60;
    if ((src_rst_gap == 0) && (dst_rst_gap == 0)) dst_rst_gap = 2000;
    src_rst_long  = (rnd(0, 3) == 0) ? 60 : 4;
    dst_rst_long  = (rnd(0, 3) == 0) ? 300 : 8;
    p_offer       = rnd(10, 100);
    p_src_ready   = rnd(30, 100);
    p_dst_ready   = rnd(30, 100);
    p_withdraw    = ((group == 1) && (rnd(0, 1) == 0)) ? rnd(2, 20) : 0;
    req_held      = p_withdraw == 0;
    max_stall     = rnd(0, 8);
    max_rsp_delay = (rnd(0, 3) == 0) ? rnd(0, 30) : rnd(0, 6);
    compute_bounds();
    $display("ehn_cdc_rr_tb: group %0d, periods %0d/%0d ps, jitter %0d/%0d ps, phases %0d/%0d",
             group, src_per, dst_per, src_jit, dst_jit, src_phase, dst_phase);
    $display("ehn_cdc_rr_tb: reset gaps %0d/%0d cycles (extra length %0d/%0d)", src_rst_gap,
             dst_rst_gap, src_rst_long, dst_rst_long);
    $display("ehn_cdc_rr_tb: offer %0d %%, ready %0d/%0d %%, withdraw %0d %%, stall %0d, %s%0d",
             p_offer, p_src_ready, p_dst_ready, p_withdraw, max_stall, "delay ", max_rsp_delay);
    $display("ehn_cdc_rr_tb: bounds: answer %0d, take %0d APB cycles", ans_max, take_max);
  end

  // The liveness bounds, in src cycles, from the cycles table with every step at its longest
  // and one more edge of margin, at the longest periods (jitter), divided by the shortest src
  // period. Answer: request level 1 APB + (3 sync + 1) core edges + the responder's stall and
  // delay + 1 core (acknowledge) + (4 + 1) APB edges (synchronizer, agreement, answer
  // register); a core reset in that time answers at once, by 6 APB edges after it. Take: the
  // path after an APB reset (the core side sees it, finishes an access, raises the
  // acknowledge, the APB side sees it and raises its alive flag, the core side sees that and
  // drops the acknowledge, the APB side sees it low): 10 APB + (stall + delay + 10) core
  // edges, with 4 APB edges of margin; after a core reset the abort window is shorter.
  task automatic compute_bounds();
    longint ts;
    longint td;
    longint ts_min;
    longint a;
    longint t;
    longint env;
    ts       = longint'(src_per) + 2 * longint'(src_jit);
    td       = longint'(dst_per) + 2 * longint'(dst_jit);
    ts_min   = longint'(src_per) - 2 * longint'(src_jit);
    env      = longint'(max_stall) + longint'(max_rsp_delay);
    a        = ts + 4 * td + (env + 2) * td + 5 * ts + 6 * ts + 2 * ts + 2 * td;
    t        = 14 * ts + (env + 10) * td;
    ans_max  = CNT_W'((a + ts_min - 1) / ts_min);
    take_max = CNT_W'((t + ts_min - 1) / ts_min);
  endtask

  // ---------------------------------------------------------------------------------------
  // Clocks: every edge at an even ps (reset changes at odd ones, so no reset coincides with
  // an edge)
  // ---------------------------------------------------------------------------------------
  initial begin
    #(src_phase + 2);
    forever begin
      src_clk = 1'b1;
      #(src_per / 2 + 2 * rnd(-src_jit / 2, src_jit / 2));
      src_clk = 1'b0;
      #(src_per / 2 + 2 * rnd(-src_jit / 2, src_jit / 2));
    end
  end

  initial begin
    #(dst_phase + 2);
    forever begin
      dst_clk = 1'b1;
      #(dst_per / 2 + 2 * rnd(-dst_jit / 2, dst_jit / 2));
      dst_clk = 1'b0;
      #(dst_per / 2 + 2 * rnd(-dst_jit / 2, dst_jit / 2));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------
  task automatic on_src_rst();
    n_src_rst = n_src_rst + 1;
    if (trace) $display("%0t APB reset", $time);
    if (cur_valid) begin
      sb_st[cur_tag]        = ST_DROP;
      sb_drop_edge[cur_tag] = dst_edges;
      n_drop                = n_drop + 1;
    end
    cur_valid  = 1'b0;
    ans_seen   = 1'b0;
    exc_active = 1'b0;
    if (win_phase == 3) win_cnt = 0;
  endtask

  task automatic on_dst_rst();
    n_dst_rst = n_dst_rst + 1;
    if (trace) $display("%0t core reset", $time);
    if (cur_valid) begin
      sb_abort_ok[cur_tag] = 1'b1;
      if (!sb_dst_taken[cur_tag]) sb_no_take[cur_tag] = 1'b1;
      if (sb_rsp_given[cur_tag]) sb_rst_after[cur_tag] = 1'b1;
    end
    win_phase                = 1;
    win_cnt                  = 0;
    back_pending             = 1'b1;
    src_edges_since_core_rst = 0;
    src_edges_since_core_rel = 0;
    dst_busy                 = 1'b0;
    dst_offer_seen           = 1'b0;
    if (exc_active && (exc_cnt < AGREE_EDGES)) exc_active = 1'b0;
  endtask

  // A delay of 1 to n periods of length per that ends at an odd ps.
  function automatic integer odd_delay(input integer n, input integer per);
    odd_delay = 2 * rnd(per / 2, n * per / 2);
    if (((longint'($time) + longint'(odd_delay)) % 2) == 0) odd_delay = odd_delay + 1;
  endfunction

  initial begin
    src_rst_n = 1'b0;
    #1;
    on_src_rst();
    fork
      repeat (2) @(posedge src_clk);
      repeat (4) @(posedge dst_clk);
    join
    @(posedge src_clk);
    #1 src_rst_n = 1'b1;
    if (src_rst_gap != 0) begin
      while (!draining) begin
        #(odd_delay(src_rst_gap, src_per));
        if (!draining) begin
          src_rst_n = 1'b0;
          on_src_rst();
          fork
            repeat (2) @(posedge src_clk);
            repeat (4) @(posedge dst_clk);
          join
          repeat (rnd(0, src_rst_long)) @(posedge src_clk);
          @(posedge src_clk);
          #1 src_rst_n = 1'b1;
          if (trace) $display("%0t APB reset released", $time);
        end
      end
    end
  end

  initial begin
    dst_rst_n = 1'b0;
    #1;
    on_dst_rst();
    repeat (2) @(posedge dst_clk);
    @(posedge dst_clk);
    #1 dst_rst_n = 1'b1;
    if (dst_rst_gap != 0) begin
      while (!draining) begin
        #(odd_delay(dst_rst_gap, dst_per));
        if (!draining) begin
          dst_rst_n = 1'b0;
          on_dst_rst();
          repeat (2) @(posedge dst_clk);
          repeat (rnd(0, dst_rst_long)) @(posedge dst_clk);
          @(posedge dst_clk);
          #1 dst_rst_n = 1'b1;
          if (trace) $display("%0t core reset released", $time);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Requester environment (src_clk): offers words with a new tag each, takes answers
  // ---------------------------------------------------------------------------------------
  integer src_stall;
  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_valid <= 1'b0;
      src_rsp_ready <= 1'b0;
      src_stall     <= 0;
    end else begin
      if (!src_req_valid || src_req_ready) begin
        src_req_valid <= 1'b0;
        if (!draining && (rnd(1, 100) <= p_offer)) begin
          src_req_valid <= 1'b1;
          src_req_data  <= {next_tag, REQ_PAY'({$urandom, $urandom})};
          next_tag      <= next_tag + 1'b1;
        end
      end else if ((p_withdraw != 0) && (rnd(1, 100) <= p_withdraw)) begin
        src_req_valid <= 1'b0;
        n_withdraw    <= n_withdraw + 1;
      end
      if (src_rsp_valid && !src_rsp_ready) src_stall <= src_stall + 1;
      else src_stall <= 0;
      src_rsp_ready <= (rnd(1, 100) <= p_src_ready) || (src_stall >= max_stall);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Responder environment (dst_clk): takes requests, answers each once after a delay
  // ---------------------------------------------------------------------------------------
  integer dst_stall;
  integer dst_delay;
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_req_ready <= 1'b0;
      dst_rsp_valid <= 1'b0;
      dst_stall     <= 0;
      dst_delay     <= 0;
    end else begin
      if (dst_req_valid && !dst_req_ready) dst_stall <= dst_stall + 1;
      else dst_stall <= 0;
      dst_req_ready <= (rnd(1, 100) <= p_dst_ready) || (dst_stall >= max_stall);
      if (dst_req_valid && dst_req_ready) begin
        dst_delay <= rnd(0, max_rsp_delay);
      end else if (dst_delay != 0) begin
        dst_delay <= dst_delay - 1;
      end
      if (dst_rsp_valid && dst_rsp_ready) begin
        dst_rsp_valid <= 1'b0;
      end else if (dst_busy && !dst_rsp_valid && (dst_delay == 0) &&
                   !(dst_req_valid && dst_req_ready)) begin
        dst_rsp_valid <= 1'b1;
        dst_rsp_data  <= {dst_tag, RSP_PAY'($urandom)};
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scoreboard, requester side: takes and answers, at each src_clk edge
  // ---------------------------------------------------------------------------------------
  reg [TAG_W-1:0] tag_v;
  always @(posedge src_clk) begin
    src_edges                = src_edges + 1;
    src_edges_since_core_rst = src_edges_since_core_rst + 1;
    if (src_rst_n) begin
      // An answer, decided when first offered.
      if (src_rsp_valid && !ans_seen) begin
        ans_seen = 1'b1;
        if (!cur_valid) begin
          sb_fail("sb_ans_once", "answer with no request outstanding", cur_tag);
        end else if (src_rsp_abort) begin
          n_abort = n_abort + 1;
          if (!sb_dst_taken[cur_tag]) n_abort_at_once = n_abort_at_once + 1;
          else n_abort_taken = n_abort_taken + 1;
          if (sb_rsp_given[cur_tag]) n_abort_refused = n_abort_refused + 1;
          if (trace) $display("%0t answer %0d abort", $time, cur_tag);
          if (!sb_abort_ok[cur_tag]) begin
            sb_fail("sb_abort_allowed", "abort answer with no core reset in reach", cur_tag);
          end
          if (sb_must_real[cur_tag]) begin
            sb_fail("sb_exception_whole", "abort after the APB side saw the answer agree", cur_tag);
          end
        end else begin
          tag_v = src_rsp_data[RSP_W-1-:TAG_W];
          if (trace) $display("%0t answer %0d real %h", $time, cur_tag, src_rsp_data);
          if (!sb_rsp_given[cur_tag] || (src_rsp_data != sb_rsp_word[cur_tag])) begin
            if ((tag_v != cur_tag) && sb_rsp_given[tag_v] &&
                (sb_rsp_word[tag_v] == src_rsp_data)) begin
              sb_fail("sb_no_stale", "answered with an earlier request's response", cur_tag);
            end else if (!sb_rsp_given[cur_tag]) begin
              sb_fail("sb_ans_word", "real answer, but the responder gave none", cur_tag);
            end else begin
              sb_fail("sb_ans_word", "real answer is not the responder's whole word", cur_tag);
            end
          end
          n_real = n_real + 1;
          if (sb_rst_after[cur_tag]) n_real_after_rst = n_real_after_rst + 1;
        end
      end
      if (src_rsp_valid && src_rsp_ready) begin
        if (cur_valid) sb_st[cur_tag] = ST_DONE;
        cur_valid = 1'b0;
        ans_seen  = 1'b0;
      end
      // A take.
      if (src_req_valid && src_req_ready) begin
        tag_v = src_req_data[REQ_W-1-:TAG_W];
        cur_tag = tag_v;
        cur_valid = 1'b1;
        ans_seen = 1'b0;
        n_req = n_req + 1;
        sb_st[tag_v] = ST_OUT;
        sb_req_word[tag_v] = src_req_data;
        sb_dst_taken[tag_v] = 1'b0;
        sb_rsp_given[tag_v] = 1'b0;
        sb_must_real[tag_v] = 1'b0;
        sb_rst_after[tag_v] = 1'b0;
        sb_abort_ok[tag_v]  = (win_phase != 0) || ((group != 0) && back_pending &&
            (src_edges_since_core_rel >= SEE_EDGES + BACK_WAIT_EDGES));
        sb_no_take[tag_v] = !dst_rst_n || (src_edges_since_core_rst <= SEE_EDGES);
        if (trace) $display("%0t take %0d%s", $time, tag_v, sb_abort_ok[tag_v] ? " (window)" : "");
      end
    end
    // The 12-cycle wait.
    if (dst_rst_n) src_edges_since_core_rel = src_edges_since_core_rel + 1;
    // Abort window.
    if (win_phase == 1) begin
      win_cnt = win_cnt + 1;
      if (win_cnt >= SEE_EDGES + 2) begin
        win_phase = 2;
        win_cnt   = 0;
      end
    end else if ((win_phase == 3) && src_rst_n) begin
      win_cnt = win_cnt + 1;
      if (win_cnt >= 5) begin
        win_phase = 0;
        if (trace) $display("%0t abort window closed", $time);
      end
    end
    // The exception's agreement count.
    if (exc_active && ($time > exc_time)) begin
      exc_cnt = exc_cnt + 1;
      if (exc_cnt == AGREE_EDGES) begin
        if (cur_valid && (cur_tag == exc_tag)) sb_must_real[exc_tag] = 1'b1;
        exc_active = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scoreboard, responder side: offers, takes and responses, at each dst_clk edge
  // ---------------------------------------------------------------------------------------
  reg [TAG_W-1:0] dtag_v;
  always @(posedge dst_clk) begin
    dst_edges = dst_edges + 1;
    if (dst_rst_n) begin
      if (!dst_req_valid) dst_offer_seen = 1'b0;
      if (dst_req_valid && !dst_offer_seen) begin
        dst_offer_seen = 1'b1;
        dst_offer_edge = dst_edges;
        if (trace) $display("%0t responder offered %0d", $time, dst_req_data[REQ_W-1-:TAG_W]);
      end
      if (dst_req_valid && dst_req_ready) begin
        dtag_v         = dst_req_data[REQ_W-1-:TAG_W];
        dst_offer_seen = 1'b0;
        n_dst_take     = n_dst_take + 1;
        if (trace) $display("%0t responder takes %0d", $time, dtag_v);
        if (sb_st[dtag_v] == ST_NONE) begin
          sb_fail("sb_take_word", "responder took a word the requester never took", dtag_v);
        end else if (dst_req_data != sb_req_word[dtag_v]) begin
          sb_fail("sb_take_word", "responder took a word other than the requester's", dtag_v);
        end else if (sb_dst_taken[dtag_v]) begin
          sb_fail("sb_take_once", "request taken twice by the responder", dtag_v);
        end else if (sb_no_take[dtag_v]) begin
          sb_fail("sb_core_rst_no_take", "request raised before a core reset taken after it",
                  dtag_v);
        end else if (sb_st[dtag_v] == ST_DONE) begin
          sb_fail("sb_take_answered", "responder took a request already answered", dtag_v);
        end else if ((sb_st[dtag_v] == ST_DROP) &&
                     (dst_offer_edge > sb_drop_edge[dtag_v] + STALE_EDGES + 1)) begin
          sb_fail("sb_apb_rst_no_take", "request offered after the APB reset was seen", dtag_v);
        end
        if (sb_st[dtag_v] == ST_DROP) n_drop_taken = n_drop_taken + 1;
        sb_dst_taken[dtag_v] = 1'b1;
        back_pending         = 1'b0;
        dst_tag              = dtag_v;
        dst_busy             = 1'b1;
      end
      if (dst_rsp_valid && dst_rsp_ready) begin
        if (trace) $display("%0t responder answers %0d %h", $time, dst_tag, dst_rsp_data);
        sb_rsp_word[dst_tag]  = dst_rsp_data;
        sb_rsp_given[dst_tag] = 1'b1;
        dst_busy              = 1'b0;
        exc_active            = 1'b1;
        exc_tag               = dst_tag;
        exc_time              = $time;
        exc_cnt               = 0;
      end
    end
    if ((win_phase == 2) && dst_rst_n) begin
      win_cnt = win_cnt + 1;
      if (win_cnt >= 4) begin
        win_phase = 3;
        win_cnt   = 0;
      end
    end
  end

  // Interface trace: each change of the crossing's outputs, at the edge that samples it.
  reg [2:0] tr_src_q = 3'b0;
  reg [1:0] tr_dst_q = 2'b0;
  always @(posedge src_clk) begin
    if (trace && ({src_req_ready, src_rsp_valid, src_rsp_abort} != tr_src_q)) begin
      $display("%0t src edge: req_ready %b rsp_valid %b abort %b (rst_n %b)", $time, src_req_ready,
               src_rsp_valid, src_rsp_abort, src_rst_n);
    end
    tr_src_q <= {src_req_ready, src_rsp_valid, src_rsp_abort};
  end
  always @(posedge dst_clk) begin
    if (trace && ({dst_req_valid, dst_rsp_ready} != tr_dst_q)) begin
      $display("%0t dst edge: req_valid %b rsp_ready %b (rst_n %b)", $time, dst_req_valid,
               dst_rsp_ready, dst_rst_n);
    end
    tr_dst_q <= {dst_req_valid, dst_rsp_ready};
  end

  // ---------------------------------------------------------------------------------------
  // Run length, drain and the end-of-run checks
  // ---------------------------------------------------------------------------------------
  initial begin
    for (k = 0; k < NTAG; k = k + 1) begin
      sb_st[k]        = ST_NONE;
      sb_dst_taken[k] = 1'b0;
      sb_rsp_given[k] = 1'b0;
      sb_abort_ok[k]  = 1'b0;
      sb_no_take[k]   = 1'b0;
      sb_must_real[k] = 1'b0;
      sb_rst_after[k] = 1'b0;
      sb_drop_edge[k] = 0;
    end
    next_tag                 = {TAG_W{1'b0}};
    cur_tag                  = {TAG_W{1'b0}};
    cur_valid                = 1'b0;
    ans_seen                 = 1'b0;
    dst_tag                  = {TAG_W{1'b0}};
    dst_busy                 = 1'b0;
    dst_offer_seen           = 1'b0;
    dst_offer_edge           = 0;
    src_edges                = 0;
    dst_edges                = 0;
    src_edges_since_core_rst = 0;
    src_edges_since_core_rel = 0;
    back_pending             = 1'b0;
    win_phase                = 0;
    win_cnt                  = 0;
    exc_active               = 1'b0;
    exc_cnt                  = 0;
    exc_time                 = 0;
    exc_tag                  = {TAG_W{1'b0}};
    n_req                    = 0;
    n_real                   = 0;
    n_abort                  = 0;
    n_abort_at_once          = 0;
    n_abort_taken            = 0;
    n_abort_refused          = 0;
    n_real_after_rst         = 0;
    n_drop                   = 0;
    n_drop_taken             = 0;
    n_dst_take               = 0;
    n_src_rst                = 0;
    n_dst_rst                = 0;
    n_withdraw               = 0;
    src_req_data             = {REQ_W{1'b0}};
    dst_rsp_data             = {RSP_W{1'b0}};
    src_req_valid            = 1'b0;
    src_rsp_ready            = 1'b0;
    dst_req_ready            = 1'b0;
    dst_rsp_valid            = 1'b0;
    wait ((src_edges >= run_cycles) || (dst_edges >= run_cycles));
    draining = 1'b1;
    // Resets stop (one in progress completes); no new offer; then every request taken must
    // be answered and taken, and the responder idle.
    wait (src_rst_n && dst_rst_n);
    repeat (32'(take_max) + 32'(ans_max) + 64) @(posedge src_clk);
    if (cur_valid || src_req_valid || src_rsp_valid || dst_busy || dst_req_valid ||
        dst_rsp_valid) begin
      sb_fail("sb_drain", "the crossing did not come to rest after the last request", cur_tag);
    end
    if (next_tag > NTAG - 2) sb_fail("sb_tags", "more offers than tags", cur_tag);
    $write("ehn_cdc_rr_tb: %0d core and %0d APB cycles done: %0d requests (%0d real, ", dst_edges,
           src_edges, n_req, n_real);
    $write("%0d aborts: %0d at once, %0d after the responder's take, %0d after its response; ",
           n_abort, n_abort_at_once, n_abort_taken, n_abort_refused);
    $write("%0d whole after a core reset; %0d dropped by an APB reset, %0d of them taken), ",
           n_real_after_rst, n_drop, n_drop_taken);
    $display("%0d responder takes, %0d APB and %0d core resets, %0d withdrawn offers", n_dst_take,
             n_src_rst, n_dst_rst, n_withdraw);
    $finish;
  end

endmodule
