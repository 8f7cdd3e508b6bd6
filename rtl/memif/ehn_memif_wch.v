// ehn_memif_wch: AW, W and B channels of one memory port.
// The port's buffer entries are queued by index in acceptance order (write queue); entries
// whose first attempt got an error response wait in a retry queue that goes first. The head
// reads its row from the buffer RAM; the row enters a two-line register queue one cycle after
// the read, whose head drives AWVALID and WVALID together (AWID = line[MEM_ID_W-1:0], so every
// write of a line has one AWID and AXI4 keeps them in order; AWUSER[0] = poison, WSTRB = the
// row's byte enables). A row is read only while the line queue is sure to have room a cycle
// later, so W runs back to back across lines. No write waits for another write's B.
// B: BREADY is always high. AXI4 answers one ID in AW order: a B belongs to the oldest write
// of its AWID owing one (each entry counts the older ones, ended writes included). OKAY
// finishes it (fin_*); an error finishes it when a newer entry of its line covers it
// (MIF_FLT_B_RETRY), queues the retry on the newest entry's first attempt, and on its retry
// finishes it as lost (fin_lost_o, MIF_FLT_B_LOST). Write timeout: a tick every
// ceil(HN_TMO_MEM / 8) cycles; an entry awaiting B for nine ticks is ended, in a cycle without
// B, as an error on its retry (flt_tmo_o), and its AWID owes a late B (2-bit count per AWID;
// at 3 a due entry is held until one comes). A late B is dropped (MIF_FLT_B_LATE), any other
// unmatched BID too (MIF_FLT_B_STRAY). Fault events registered, line and entry from the CAM.
// Latency: row read in cycle c, AWVALID and WVALID from c+2. Ordering: retries first, then
// acceptance order.

module ehn_memif_wch (
  clk,
  rst_n,
  push_valid_i,
  push_idx_i,
  ent_newest_i,
  ent_line_i,
  cfg_tmo_mem_i,
  rd_req_o,
  rd_idx_o,
  rd_gnt_i,
  rd_data_i,
  fin_valid_o,
  fin_idx_o,
  fin_lost_o,
  flt_valid_o,
  flt_kind_o,
  flt_id_o,
  flt_line_o,
  flt_ent_o,
  flt_tmo_o,
  mem_awid_o,
  mem_awaddr_o,
  mem_awlen_o,
  mem_awsize_o,
  mem_awburst_o,
  mem_awlock_o,
  mem_awcache_o,
  mem_awprot_o,
  mem_awqos_o,
  mem_awuser_o,
  mem_awvalid_o,
  mem_awready_i,
  mem_wdata_o,
  mem_wstrb_o,
  mem_wlast_o,
  mem_wvalid_o,
  mem_wready_i,
  mem_bid_i,
  mem_bresp_i,
  mem_bvalid_i,
  mem_bready_o
);

  parameter PA_W = 40;  // physical address width
  parameter WBB_DEPTH = 64;  // write-back buffer entries of this port, power of 2

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam IDX_W = $clog2(WBB_DEPTH);
  localparam ROW_W = LINE_W + 1 + EHN_LINE_BE_W + EHN_LINE_W;
  localparam LQ_W = IDX_W + ROW_W;  // {entry, row}
  localparam LQ_DEPTH = 2;

  // AW field values of a one-line write
  localparam [AXI_LEN_W-1:0] WCH_AXLEN = 8'd1;  // two beats
  localparam [AXI_SIZE_W-1:0] WCH_AXSIZE = 3'd5;  // 32 bytes per beat
  localparam [AXI_CACHE_W-1:0] WCH_AXCACHE = 4'b0011;  // bufferable, modifiable

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Entry written into the buffer (to be issued)
  input wire push_valid_i;
  input wire [IDX_W-1:0] push_idx_i;
  // Entry state from the buffer
  input wire [WBB_DEPTH-1:0] ent_newest_i;  // newest entry of its line
  input wire [WBB_DEPTH*LINE_W-1:0] ent_line_i;
  // HN_TMO_MEM: write timeout in cycles (0: off)
  input wire [REG_DATA_W-1:0] cfg_tmo_mem_i;
  // Buffer RAM read (row in the cycle after a grant)
  output wire rd_req_o;
  output wire [IDX_W-1:0] rd_idx_o;
  input wire rd_gnt_i;
  input wire [ROW_W-1:0] rd_data_i;
  // Entry finished: OKAY, an error covered by a newer entry, or lost (error on the retry, or
  // the timeout, of the newest entry: fin_lost_o)
  output wire fin_valid_o;
  output wire [IDX_W-1:0] fin_idx_o;
  output wire fin_lost_o;
  // Write-side fault event, registered
  output wire flt_valid_o;
  output wire [MIF_FLT_B_KIND_W-1:0] flt_kind_o;
  output wire [MEM_ID_W-1:0] flt_id_o;
  output wire [LINE_W-1:0] flt_line_o;
  output wire [IDX_W-1:0] flt_ent_o;  // buffer entry (zero for a stray BID)
  output wire flt_tmo_o;  // ended by the write timeout (no B)
  // AXI4 AW channel
  output wire [MEM_ID_W-1:0] mem_awid_o;
  output wire [PA_W-1:0] mem_awaddr_o;
  output wire [AXI_LEN_W-1:0] mem_awlen_o;
  output wire [AXI_SIZE_W-1:0] mem_awsize_o;
  output wire [AXI_BURST_W-1:0] mem_awburst_o;
  output wire mem_awlock_o;
  output wire [AXI_CACHE_W-1:0] mem_awcache_o;
  output wire [AXI_PROT_W-1:0] mem_awprot_o;
  output wire [AXI_QOS_W-1:0] mem_awqos_o;
  output wire [MEM_AWUSER_W-1:0] mem_awuser_o;
  output wire mem_awvalid_o;
  input wire mem_awready_i;
  // AXI4 W channel
  output wire [EHN_BEAT_W-1:0] mem_wdata_o;
  output wire [EHN_BEAT_BE_W-1:0] mem_wstrb_o;
  output wire mem_wlast_o;
  output wire mem_wvalid_o;
  input wire mem_wready_i;
  // AXI4 B channel
  input wire [MEM_ID_W-1:0] mem_bid_i;
  input wire [AXI_RESP_W-1:0] mem_bresp_i;
  input wire mem_bvalid_i;
  output wire mem_bready_o;

  generate
    if (LINE_W < MEM_ID_W) begin : g_bad_id_w
      $error("ehn_memif_wch: AWID is taken from the line and needs MEM_ID_W line bits");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Write queue and retry queue (never full: each holds at most the WBB_DEPTH entries)
  // -------------------------------------------------------------------------
  wire             wch_wq_valid;
  wire [IDX_W-1:0] wch_wq_idx;
  wire             wch_wq_pop;
  wire             wch_rq_push;
  wire [IDX_W-1:0] wch_rq_push_idx;
  wire             wch_rq_valid;
  wire [IDX_W-1:0] wch_rq_idx;
  wire             wch_rq_pop;

  ehn_fifo #(
    .WIDTH(IDX_W),
    .DEPTH(WBB_DEPTH)
  ) u_wq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (push_valid_i),
    /* verilator lint_off PINCONNECTEMPTY */
    .in_ready_o (),              // never full: it holds at most the entries in use
    /* verilator lint_on PINCONNECTEMPTY */
    .in_data_i  (push_idx_i),
    .out_valid_o(wch_wq_valid),
    .out_ready_i(wch_wq_pop),
    .out_data_o (wch_wq_idx),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()               // occupancy not needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ehn_fifo #(
    .WIDTH(IDX_W),
    .DEPTH(WBB_DEPTH)
  ) u_rq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (wch_rq_push),
    /* verilator lint_off PINCONNECTEMPTY */
    .in_ready_o (),                 // never full: it holds at most the entries in use
    /* verilator lint_on PINCONNECTEMPTY */
    .in_data_i  (wch_rq_push_idx),
    .out_valid_o(wch_rq_valid),
    .out_ready_i(wch_rq_pop),
    .out_data_o (wch_rq_idx),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()                  // occupancy not needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // -------------------------------------------------------------------------
  // Head row read into the line queue
  // -------------------------------------------------------------------------
  wire                          wch_head_valid;
  wire [             IDX_W-1:0] wch_head_idx;
  wire                          wch_lq_pop;
  wire [$clog2(LQ_DEPTH+1)-1:0] wch_lq_count;
  wire [                   2:0] wch_lq_next;  // occupancy a cycle later, without new reads
  wire                          wch_lq_room;
  reg                           wch_ld_q;  // a row read was granted in the previous cycle
  reg  [             IDX_W-1:0] wch_ld_idx_q;

  assign wch_head_valid = wch_rq_valid || wch_wq_valid;
  assign wch_head_idx   = wch_rq_valid ? wch_rq_idx : wch_wq_idx;
  assign wch_lq_next    = {1'b0, wch_lq_count} + {2'b00, wch_ld_q} - {2'b00, wch_lq_pop};
  assign wch_lq_room    = (wch_lq_next < LQ_DEPTH);
  assign rd_req_o       = wch_head_valid && wch_lq_room;
  assign rd_idx_o       = wch_head_idx;
  assign wch_rq_pop     = rd_req_o && rd_gnt_i && wch_rq_valid;
  assign wch_wq_pop     = rd_req_o && rd_gnt_i && !wch_rq_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wch_ld_q <= 1'b0;
    end else begin
      wch_ld_q <= rd_req_o && rd_gnt_i;
    end
  end

  always @(posedge clk) begin
    if (rd_req_o && rd_gnt_i) begin
      wch_ld_idx_q <= wch_head_idx;
    end
  end

  wire             wch_lq_valid;
  wire [ LQ_W-1:0] wch_lq_data;
  wire [IDX_W-1:0] wch_cur_idx;
  wire [ROW_W-1:0] wch_cur_row;

  // The room check above guarantees the queue is not full when the row arrives.
  ehn_fifo #(
    .WIDTH(LQ_W),
    .DEPTH(LQ_DEPTH)
  ) u_lq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (wch_ld_q),
    /* verilator lint_off PINCONNECTEMPTY */
    .in_ready_o (),                           // room checked before the read
    /* verilator lint_on PINCONNECTEMPTY */
    .in_data_i  ({wch_ld_idx_q, rd_data_i}),
    .out_valid_o(wch_lq_valid),
    .out_ready_i(wch_lq_pop),
    .out_data_o (wch_lq_data),
    .count_o    (wch_lq_count)
  );

  assign {wch_cur_idx, wch_cur_row} = wch_lq_data;

  // -------------------------------------------------------------------------
  // AW once, W beat 0 then beat 1, from the line queue head
  // -------------------------------------------------------------------------
  reg  wch_aw_done_q;
  reg  wch_aw_done_d;
  reg  wch_w_done_q;
  reg  wch_w_done_d;
  reg  wch_w_beat_q;
  reg  wch_w_beat_d;
  wire wch_aw_fire;
  wire wch_w_fire;
  wire wch_aw_fin;
  wire wch_w_fin;

  assign mem_awvalid_o = wch_lq_valid && !wch_aw_done_q;
  assign mem_wvalid_o  = wch_lq_valid && !wch_w_done_q;
  assign wch_aw_fire   = mem_awvalid_o && mem_awready_i;
  assign wch_w_fire    = mem_wvalid_o && mem_wready_i;
  assign wch_aw_fin    = wch_aw_done_q || wch_aw_fire;
  assign wch_w_fin     = wch_w_done_q || (wch_w_fire && wch_w_beat_q);
  assign wch_lq_pop    = wch_lq_valid && wch_aw_fin && wch_w_fin;

  always @* begin
    wch_aw_done_d = wch_aw_done_q;
    if (wch_lq_pop) begin
      wch_aw_done_d = 1'b0;
    end else if (wch_aw_fire) begin
      wch_aw_done_d = 1'b1;
    end
  end

  always @* begin
    wch_w_done_d = wch_w_done_q;
    if (wch_lq_pop) begin
      wch_w_done_d = 1'b0;
    end else if (wch_w_fire && wch_w_beat_q) begin
      wch_w_done_d = 1'b1;
    end
  end

  always @* begin
    wch_w_beat_d = wch_w_beat_q;
    if (wch_w_fire) begin
      wch_w_beat_d = !wch_w_beat_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wch_aw_done_q <= 1'b0;
      wch_w_done_q  <= 1'b0;
      wch_w_beat_q  <= 1'b0;
    end else begin
      wch_aw_done_q <= wch_aw_done_d;
      wch_w_done_q  <= wch_w_done_d;
      wch_w_beat_q  <= wch_w_beat_d;
    end
  end

  wire [       LINE_W-1:0] wch_line;
  wire                     wch_poison;
  wire [EHN_LINE_BE_W-1:0] wch_be;
  wire [   EHN_LINE_W-1:0] wch_data;

  wire [     MEM_ID_W-1:0] wch_cur_awid;

  assign {wch_line, wch_poison, wch_be, wch_data} = wch_cur_row;
  assign wch_cur_awid = wch_line[MEM_ID_W-1:0];

  assign mem_awid_o = wch_cur_awid;
  assign mem_awaddr_o = {wch_line, {EHN_LINE_OFF_W{1'b0}}};
  assign mem_awlen_o = WCH_AXLEN;
  assign mem_awsize_o = WCH_AXSIZE;
  assign mem_awburst_o = AXI_BURST_INCR;
  assign mem_awlock_o = 1'b0;
  assign mem_awcache_o = WCH_AXCACHE;
  assign mem_awprot_o = {AXI_PROT_W{1'b0}};
  assign mem_awqos_o = {AXI_QOS_W{1'b0}};
  assign mem_awuser_o = {{(MEM_AWUSER_W - 1) {1'b0}}, wch_poison};

  assign mem_wdata_o = wch_w_beat_q ? wch_data[EHN_LINE_W-1:EHN_BEAT_W] : wch_data[EHN_BEAT_W-1:0];
  assign mem_wstrb_o = wch_w_beat_q ? wch_be[EHN_LINE_BE_W-1:EHN_BEAT_BE_W] :
      wch_be[EHN_BEAT_BE_W-1:0];
  assign mem_wlast_o = wch_w_beat_q;

  // -------------------------------------------------------------------------
  // Write timeout time base: a tick every P = ceil(HN_TMO_MEM / 8) cycles (none while 0)
  // -------------------------------------------------------------------------
  localparam STEP_W = REG_DATA_W - 2;  // ceil(HN_TMO_MEM / 8) of any 32-bit HN_TMO_MEM
  localparam [STEP_W-1:0] STEP_ONE = {{(STEP_W - 1) {1'b0}}, 1'b1};
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_IDLE = 4'd0;
  localparam [AGE_W-1:0] AGE_START = 4'd1;
  localparam [AGE_W-1:0] AGE_DUE = 4'd10;  // nine ticks after the start
  localparam [AGE_W-1:0] AGE_HELD = 4'd11;  // due, but its AWID owes OWE_MAX late B responses
  localparam [AGE_W-1:0] AGE_ONE = 4'd1;
  // An entry's count of the older writes of its AWID that still owe a B (awaiting entries and
  // ended writes whose late B is owed): up to WBB_DEPTH - 1 + OWE_MAX.
  localparam AHD_W = IDX_W + 1;
  localparam [AHD_W-1:0] AHD_ZERO = {AHD_W{1'b0}};
  localparam [AHD_W-1:0] AHD_ONE = {{(AHD_W - 1) {1'b0}}, 1'b1};
  // Late B responses owed per AWID (writes ended by the timeout whose B has not come)
  localparam N_AWID = 1 << MEM_ID_W;
  localparam OWE_W = 2;
  localparam [OWE_W-1:0] OWE_ZERO = {OWE_W{1'b0}};
  localparam [OWE_W-1:0] OWE_ONE = {{(OWE_W - 1) {1'b0}}, 1'b1};
  localparam [OWE_W-1:0] OWE_MAX = {OWE_W{1'b1}};

  reg  [  STEP_W-1:0] wch_step_q;  // cycles to the next tick
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_DATA_W:0] wch_period_sum;  // bits 2:0 are the rounding, dropped by the shift
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  STEP_W-1:0] wch_period;  // P
  wire                wch_tmo_on;
  wire                wch_tick;

  assign wch_period_sum = {1'b0, cfg_tmo_mem_i} + {{(REG_DATA_W - 2) {1'b0}}, 3'd7};
  assign wch_period     = wch_period_sum[REG_DATA_W:3];
  assign wch_tmo_on     = (cfg_tmo_mem_i != {REG_DATA_W{1'b0}});
  assign wch_tick       = wch_tmo_on && (wch_step_q == {STEP_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wch_step_q <= {STEP_W{1'b0}};
    end else if (!wch_tmo_on) begin
      wch_step_q <= {STEP_W{1'b0}};
    end else if (wch_tick) begin
      wch_step_q <= wch_period - STEP_ONE;
    end else begin
      wch_step_q <= wch_step_q - STEP_ONE;
    end
  end

  // -------------------------------------------------------------------------
  // B: AXI4 returns the B responses of one ID in AW order, so a B belongs to the oldest write
  // of its AWID that owes one. A write ended by the timeout keeps its place in that order: it
  // is counted in its AWID's owed count and in every younger entry's count until its late B
  // comes, which is dropped (MIF_FLT_B_LATE) and never taken for a younger write. Retry once on
  // an error response unless a newer entry of the line covers the write.
  // -------------------------------------------------------------------------
  reg  [   WBB_DEPTH-1:0] wch_await_q;  // AW sent, B not yet received
  reg  [   WBB_DEPTH-1:0] wch_await_d;
  reg  [   WBB_DEPTH-1:0] wch_retried_q;  // the current attempt is the retry
  reg  [   WBB_DEPTH-1:0] wch_retried_d;
  reg  [N_AWID*OWE_W-1:0] wch_owed_q;  // late B responses owed, per AWID
  reg  [N_AWID*OWE_W-1:0] wch_owed_d;
  wire [   WBB_DEPTH-1:0] wch_bmatch;  // the entry the B belongs to (one-hot or zero)
  wire [   WBB_DEPTH-1:0] wch_due;  // timeout due
  wire [   WBB_DEPTH-1:0] wch_tmo_oh;  // the lowest due entry (one-hot or zero)
  wire [   WBB_DEPTH-1:0] wch_aw_same;  // awaiting entries of the AWID being issued
  wire [   WBB_DEPTH-1:0] wch_rm_oh;  // entry that stops awaiting B now
  wire [       IDX_W-1:0] wch_bm_idx;
  wire [       IDX_W-1:0] wch_tmo_idx;
  wire [       IDX_W-1:0] wch_rm_idx;
  wire [    MEM_ID_W-1:0] wch_tmo_id;  // AWID of the lowest due entry
  wire [    MEM_ID_W-1:0] wch_rm_id;  // AWID of the entry that stops awaiting B
  wire [       OWE_W-1:0] wch_owed_bid;  // owed late B responses of the BID
  wire [       OWE_W-1:0] wch_owed_tmo;  // of the due entry's AWID
  wire [       OWE_W-1:0] wch_owed_aw;  // of the AWID being issued
  wire [       AHD_W-1:0] wch_aw_older;  // awaiting entries of that AWID
  wire [       AHD_W-1:0] wch_aw_ahead;  // count of the write issued now
  wire                    wch_b_ok;  // the B names an entry awaiting B
  wire                    wch_b_late;  // the B is owed to a write ended by the timeout
  wire                    wch_b_err;
  wire                    wch_newest;  // the ended entry is the newest of its line
  wire                    wch_b_retry;
  wire                    wch_tmo_due;  // a due entry and no B this cycle
  wire                    wch_tmo_take;  // the due entry is ended now
  wire                    wch_tmo_hold;  // its AWID's owed count is full: held, not ended
  wire                    wch_rm;
  wire                    wch_ord;  // a B takes the oldest write of its AWID out of order
  wire                    wch_end_lost;

  assign mem_bready_o = 1'b1;
  assign wch_owed_bid = wch_owed_q[mem_bid_i*OWE_W+:OWE_W];
  assign wch_owed_tmo = wch_owed_q[wch_tmo_id*OWE_W+:OWE_W];
  assign wch_owed_aw = wch_owed_q[wch_cur_awid*OWE_W+:OWE_W];
  // An awaiting entry with a zero count is older than every owed late B of its AWID (the
  // count includes them), so it takes the B; else the B is the oldest owed late one.
  assign wch_b_ok = mem_bvalid_i && |wch_bmatch;
  assign wch_b_late = mem_bvalid_i && !(|wch_bmatch) && (wch_owed_bid != OWE_ZERO);
  assign wch_b_err = mem_bresp_i[1];
  assign wch_tmo_due = !mem_bvalid_i && |wch_due;
  assign wch_tmo_take = wch_tmo_due && (wch_owed_tmo != OWE_MAX);
  assign wch_tmo_hold = wch_tmo_due && (wch_owed_tmo == OWE_MAX);
  assign wch_rm = wch_b_ok || wch_tmo_take;
  assign wch_ord = wch_b_ok || wch_b_late;
  assign wch_rm_oh = wch_b_ok ? wch_bmatch : wch_tmo_oh;
  assign wch_rm_idx = wch_b_ok ? wch_bm_idx : wch_tmo_idx;
  assign wch_tmo_id = ent_line_i[wch_tmo_idx*LINE_W+:MEM_ID_W];
  assign wch_rm_id = wch_b_ok ? mem_bid_i : wch_tmo_id;
  assign wch_newest = ent_newest_i[wch_rm_idx];
  assign wch_b_retry = wch_b_ok && wch_b_err && wch_newest && !wch_retried_q[wch_bm_idx];
  // Lost: the newest entry's retry failed, or it timed out (a timeout is never retried).
  assign wch_end_lost    = wch_newest && ((wch_b_ok && wch_b_err && wch_retried_q[wch_bm_idx]) ||
      wch_tmo_take);
  assign wch_rq_push = wch_b_retry;
  assign wch_rq_push_idx = wch_bm_idx;
  assign fin_valid_o = wch_rm && !wch_b_retry;
  assign fin_idx_o = wch_rm_idx;
  assign fin_lost_o = wch_end_lost;

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_bm_enc (
    .onehot_i(wch_bmatch),
    .idx_o   (wch_bm_idx)
  );

  ehn_first_one #(
    .N(WBB_DEPTH)
  ) u_tmo_first (
    .vec_i  (wch_due),
    .first_o(wch_tmo_oh),
    /* verilator lint_off PINCONNECTEMPTY */
    .above_o()             // only the one-hot lowest bit is needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_tmo_enc (
    .onehot_i(wch_tmo_oh),
    .idx_o   (wch_tmo_idx)
  );

  // Count of the issued write: the awaiting writes of its AWID and its owed late B responses,
  // less one that a B takes now. A timeout now moves a write from the first to the second.
  ehn_popcount #(
    .N(WBB_DEPTH)
  ) u_aw_cnt (
    .vec_i(wch_aw_same),
    .cnt_o(wch_aw_older)
  );

  assign wch_aw_ahead = wch_aw_older + {{(AHD_W - OWE_W) {1'b0}}, wch_owed_aw} -
      ((wch_ord && (mem_bid_i == wch_cur_awid)) ? AHD_ONE : AHD_ZERO);

  // Owed late B responses per AWID: one more when a write is ended by the timeout, one less
  // when its late B comes (never both in one cycle: the timeout waits for a cycle without B).
  integer owe_id;
  always @* begin
    wch_owed_d = wch_owed_q;
    for (owe_id = 0; owe_id < N_AWID; owe_id = owe_id + 1) begin
      if (wch_b_late && (mem_bid_i == owe_id[MEM_ID_W-1:0])) begin
        wch_owed_d[owe_id*OWE_W+:OWE_W] = wch_owed_q[owe_id*OWE_W+:OWE_W] - OWE_ONE;
      end else if (wch_tmo_take && (wch_tmo_id == owe_id[MEM_ID_W-1:0])) begin
        wch_owed_d[owe_id*OWE_W+:OWE_W] = wch_owed_q[owe_id*OWE_W+:OWE_W] + OWE_ONE;
      end
    end
  end

  genvar ent;
  generate
    for (ent = 0; ent < WBB_DEPTH; ent = ent + 1) begin : g_ent
      reg  [   AHD_W-1:0] ahead_q;  // older writes of this AWID that owe a B
      reg  [   AHD_W-1:0] ahead_d;
      reg  [   AGE_W-1:0] age_q;
      reg  [   AGE_W-1:0] age_d;
      wire [MEM_ID_W-1:0] awid;
      wire                same_b;  // awaits B with the AWID of the B of this cycle
      wire                issue;
      wire                leave;
      wire                hold;

      assign awid             = ent_line_i[ent*LINE_W+:MEM_ID_W];
      assign issue            = wch_aw_fire && (wch_cur_idx == ent);
      assign leave            = wch_rm && wch_rm_oh[ent];
      assign hold             = wch_tmo_hold && wch_tmo_oh[ent];
      assign same_b           = wch_await_q[ent] && (awid == mem_bid_i);
      assign wch_bmatch[ent]  = same_b && (ahead_q == AHD_ZERO);
      assign wch_aw_same[ent] = wch_await_q[ent] && (awid == wch_cur_awid);
      assign wch_due[ent]     = wch_await_q[ent] && (age_q == AGE_DUE);

      always @* begin
        wch_await_d[ent] = wch_await_q[ent];
        if (leave) begin
          wch_await_d[ent] = 1'b0;
        end
        if (issue) begin
          wch_await_d[ent] = 1'b1;
        end
      end

      // Only a B takes a write out of its AWID's order (the oldest one: count zero, or an
      // owed late one older than every awaiting entry), so every other count drops by one.
      always @* begin
        ahead_d = ahead_q;
        if (issue) begin
          ahead_d = wch_aw_ahead;
        end else if (wch_ord && same_b && (ahead_q != AHD_ZERO)) begin
          ahead_d = ahead_q - AHD_ONE;
        end
      end

      // A held entry is due again once a late B of its AWID makes room in the owed count.
      always @* begin
        age_d = age_q;
        if (issue) begin
          age_d = AGE_START;
        end else if (leave) begin
          age_d = AGE_IDLE;
        end else if (hold) begin
          age_d = AGE_HELD;
        end else if ((age_q == AGE_HELD) && wch_b_late && (awid == mem_bid_i)) begin
          age_d = AGE_DUE;
        end else if (wch_tick && (age_q != AGE_IDLE) && (age_q != AGE_DUE) &&
                     (age_q != AGE_HELD)) begin
          age_d = age_q + AGE_ONE;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ahead_q <= AHD_ZERO;
          age_q   <= AGE_IDLE;
        end else begin
          ahead_q <= ahead_d;
          age_q   <= age_d;
        end
      end

      always @* begin
        wch_retried_d[ent] = wch_retried_q[ent];
        if (push_valid_i && (push_idx_i == ent)) begin
          wch_retried_d[ent] = 1'b0;
        end else if (wch_b_retry && (wch_bm_idx == ent)) begin
          wch_retried_d[ent] = 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wch_await_q   <= {WBB_DEPTH{1'b0}};
      wch_retried_q <= {WBB_DEPTH{1'b0}};
      wch_owed_q    <= {(N_AWID * OWE_W) {1'b0}};
    end else begin
      wch_await_q   <= wch_await_d;
      wch_retried_q <= wch_retried_d;
      wch_owed_q    <= wch_owed_d;
    end
  end

  // -------------------------------------------------------------------------
  // Fault event register
  // -------------------------------------------------------------------------
  reg                         wch_flt_valid_q;
  reg  [MIF_FLT_B_KIND_W-1:0] wch_flt_kind_q;
  reg  [        MEM_ID_W-1:0] wch_flt_id_q;
  reg  [          LINE_W-1:0] wch_flt_line_q;
  reg  [           IDX_W-1:0] wch_flt_ent_q;
  reg                         wch_flt_tmo_q;
  wire                        wch_flt_now;
  wire [MIF_FLT_B_KIND_W-1:0] wch_flt_kind;

  assign wch_flt_now = (mem_bvalid_i && (!wch_b_ok || wch_b_err)) || wch_tmo_take;
  assign wch_flt_kind = wch_b_late ? MIF_FLT_B_LATE :
      ((mem_bvalid_i && !wch_b_ok) ? MIF_FLT_B_STRAY :
      (wch_end_lost ? MIF_FLT_B_LOST : MIF_FLT_B_RETRY));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wch_flt_valid_q <= 1'b0;
    end else begin
      wch_flt_valid_q <= wch_flt_now;
    end
  end

  always @(posedge clk) begin
    if (wch_flt_now) begin
      wch_flt_kind_q <= wch_flt_kind;
      wch_flt_id_q   <= wch_rm ? wch_rm_id : mem_bid_i;
      wch_flt_line_q <= wch_rm ? ent_line_i[wch_rm_idx*LINE_W+:LINE_W] : {LINE_W{1'b0}};
      wch_flt_ent_q  <= wch_rm ? wch_rm_idx : {IDX_W{1'b0}};
      wch_flt_tmo_q  <= wch_tmo_take;
    end
  end

  assign flt_valid_o = wch_flt_valid_q;
  assign flt_kind_o  = wch_flt_kind_q;
  assign flt_id_o    = wch_flt_id_q;
  assign flt_line_o  = wch_flt_line_q;
  assign flt_ent_o   = wch_flt_ent_q;
  assign flt_tmo_o   = wch_flt_tmo_q;

  // Unused: BRESP[0] (OKAY and EXOKAY are both success; SLVERR and DECERR both errors).
  wire wch_unused;
  assign wch_unused = mem_bresp_i[0];

endmodule
