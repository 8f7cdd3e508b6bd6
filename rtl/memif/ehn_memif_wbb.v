// ehn_memif_wbb: write-back buffer of one memory port, WBB_DEPTH line entries.
// Line CAM, entry state and pin counts are flops; each entry's row {line, poison, byte
// enables, data} is a word of an ehn_ram_2p. A write accepted for this port in cycle t
// (in_valid_i) takes the lowest free entry, which answers read lookups from t+1; in t+1 the
// row of the newest older entry of the same line is read from the RAM (stage A), in t+2 the
// write's enabled bytes are merged over it and the row is written (stage B), so the newest
// entry holds every buffered byte of its line. A late write (in_late_i: an I/O PutV) brings
// its data and byte enables in t+1 on late_*, which stage B takes instead of stage A's.
// The entry is pushed to the write channel in t+2 (push_*); it never waits for an older entry
// (the write channel orders a line's writes by AWID). It is freed one cycle after it has
// finished (fin_*) with no read holding a pin on it. A lost write (fin_lost_i) puts its line
// in a 16-line lost-line record (kept as a lost entry while the record is full, then an
// overflow flag poisons the port), cleared by the next write of the line.
// Read lookup (rd_*): combinational compare with the newest entry of each line and with the
// record (rd_lost_o: poisoned); an accepted read that hits pins the entry until pin_dec_*.
// RAM read port: one reader per cycle by fixed priority: stage A's older-row read, the
// write channel (wch_rd_*), the read return (ovl_rd_*); ram_rd_data_o holds the granted
// reader's row in the next cycle. Grants depend on stage A registers only.
// Handshakes: in_valid_i only while free_o (registered valid flags, ORed); events elsewhere.

module ehn_memif_wbb (
  clk,
  rst_n,
  trk_line_i,
  swb_line_i,
  in_valid_i,
  in_sel_swb_i,
  in_data_i,
  in_be_i,
  in_poison_i,
  in_late_i,
  late_data_i,
  late_be_i,
  free_o,
  room_o,
  rd_valid_i,
  rd_line_i,
  rd_hit_o,
  rd_hit_idx_o,
  rd_lost_o,
  pin_dec_valid_i,
  pin_dec_idx_i,
  push_valid_o,
  push_idx_o,
  fin_valid_i,
  fin_idx_i,
  fin_lost_i,
  ent_newest_o,
  ent_lost_o,
  ent_line_o,
  wch_rd_req_i,
  wch_rd_idx_i,
  wch_rd_gnt_o,
  ovl_rd_req_i,
  ovl_rd_idx_i,
  ovl_rd_gnt_o,
  ram_rd_data_o
);

  parameter TRK_DEPTH = 128;  // tracker entries (bounds the pin count)
  parameter PA_W = 40;  // physical address width
  parameter WBB_DEPTH = 64;  // buffer entries, power of 2

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam IDX_W = $clog2(WBB_DEPTH);
  // Row: {line, poison, byte enables, data}
  localparam ROW_W = LINE_W + 1 + EHN_LINE_BE_W + EHN_LINE_W;
  // A pin count never exceeds the number of reads in flight, at most TRK_DEPTH.
  localparam PIN_W = TRK_W + 1;
  localparam [PIN_W-1:0] PIN_ZERO = {PIN_W{1'b0}};
  localparam [PIN_W-1:0] PIN_ONE = {{(PIN_W - 1) {1'b0}}, 1'b1};
  // Lost-line record: lines whose newest write is lost, held without a buffer entry
  localparam LOST_N = 16;
  // Lost entries kept in the buffer while the record is full; KEEP_FREE entries stay for writes
  localparam KEEP_FREE = 4;
  localparam KEEP_W = IDX_W + 1;
  localparam [KEEP_W-1:0] KEEP_MAX = WBB_DEPTH - KEEP_FREE;
  localparam [KEEP_W-1:0] KEEP_ONE = {{(KEEP_W - 1) {1'b0}}, 1'b1};
  localparam FREE_W = $clog2(WBB_DEPTH + 1);
  localparam [FREE_W-1:0] FREE_ROOM = 3;  // the write selected now and the tracker's two stages

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Lines of both write inputs (compared in parallel; the grant selects the match)
  input wire [LINE_W-1:0] trk_line_i;
  input wire [LINE_W-1:0] swb_line_i;
  // Write accepted for this port (handshake cycle): which input, and its data
  input wire in_valid_i;
  input wire in_sel_swb_i;
  input wire [EHN_LINE_W-1:0] in_data_i;
  input wire [EHN_LINE_BE_W-1:0] in_be_i;
  input wire in_poison_i;
  // A late write: its data and byte enables come one cycle after in_valid_i, on late_*
  input wire in_late_i;
  input wire [EHN_LINE_W-1:0] late_data_i;
  input wire [EHN_LINE_BE_W-1:0] late_be_i;
  output wire free_o;  // an entry is free
  output wire room_o;  // registered: at least FREE_ROOM entries are free
  // Read lookup (rd_valid_i: the read is accepted for this port)
  input wire rd_valid_i;
  input wire [LINE_W-1:0] rd_line_i;
  output wire rd_hit_o;
  output wire [IDX_W-1:0] rd_hit_idx_o;
  output wire rd_lost_o;  // the line's write is lost (record, or the record overflowed)
  // Pin release by the read return (the overlaid read's last beat)
  input wire pin_dec_valid_i;
  input wire [IDX_W-1:0] pin_dec_idx_i;
  // Entry written, to the write channel (cycle after the handshake)
  output wire push_valid_o;
  output wire [IDX_W-1:0] push_idx_o;
  // Entry finished (final B response or timeout) from the write channel; lost: its data did
  // not reach memory
  input wire fin_valid_i;
  input wire [IDX_W-1:0] fin_idx_i;
  input wire fin_lost_i;
  // Entry state for the write channel and the read return
  output wire [WBB_DEPTH-1:0] ent_newest_o;  // newest entry of its line
  output wire [WBB_DEPTH-1:0] ent_lost_o;  // lost write: reads of it are poisoned
  output wire [WBB_DEPTH*LINE_W-1:0] ent_line_o;
  // RAM read port requests and grants
  input wire wch_rd_req_i;
  input wire [IDX_W-1:0] wch_rd_idx_i;
  output wire wch_rd_gnt_o;
  input wire ovl_rd_req_i;
  input wire [IDX_W-1:0] ovl_rd_idx_i;
  output wire ovl_rd_gnt_o;
  output wire [ROW_W-1:0] ram_rd_data_o;

  generate
    if (WBB_DEPTH < 4 || WBB_DEPTH > 128 || (1 << IDX_W) != WBB_DEPTH) begin : g_bad_depth
      $error("ehn_memif_wbb: WBB_DEPTH must be a power of 2 from 4 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Entry state vectors
  // -------------------------------------------------------------------------
  reg  [WBB_DEPTH-1:0] wbb_valid_q;  // entry in use
  reg  [WBB_DEPTH-1:0] wbb_newest_q;  // newest entry of its line
  reg  [WBB_DEPTH-1:0] wbb_fin_q;  // final B response received (or timed out)
  reg  [WBB_DEPTH-1:0] wbb_lost_q;  // the write is lost (kept, poisoned, while newest)
  wire [WBB_DEPTH-1:0] wbb_lost_now;  // lost event of this cycle, one-hot or zero
  wire [WBB_DEPTH-1:0] wbb_alloc_oh;  // lowest free entry
  wire [    IDX_W-1:0] wbb_alloc_idx;
  wire                 wbb_any_free;
  wire [WBB_DEPTH-1:0] wbb_match_trk;  // valid entries of the tracker write's line
  wire [WBB_DEPTH-1:0] wbb_match_swb;  // valid entries of the forwarded line
  wire [   LINE_W-1:0] wbb_in_line;
  wire [WBB_DEPTH-1:0] wbb_prev_oh;  // the newest of them (one-hot or zero)
  wire [    IDX_W-1:0] wbb_prev_idx;
  wire                 wbb_prev_hit;
  wire                 wbb_prev_lost;  // the older entry is lost (or becomes lost now)
  wire [WBB_DEPTH-1:0] wbb_rd_sel;  // newest entry of the looked-up line

  ehn_first_one #(
    .N(WBB_DEPTH)
  ) u_alloc_first (
    .vec_i  (~wbb_valid_q),
    .first_o(wbb_alloc_oh),
    /* verilator lint_off PINCONNECTEMPTY */
    .above_o()               // only the one-hot lowest bit is needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_alloc_enc (
    .onehot_i(wbb_alloc_oh),
    .idx_o   (wbb_alloc_idx)
  );

  assign wbb_any_free = ~&wbb_valid_q;
  assign free_o       = wbb_any_free;

  // Both offered lines are compared with the entries in parallel and reduced (newest entry,
  // hit, finished, index, bypass) for each input; the grant selects the results after, so
  // the intake arbiter is not in front of the CAM or its reduction trees.
  wire [WBB_DEPTH-1:0] wbb_prev_oh_trk;
  wire [WBB_DEPTH-1:0] wbb_prev_oh_swb;
  wire [    IDX_W-1:0] wbb_prev_idx_trk;
  wire [    IDX_W-1:0] wbb_prev_idx_swb;
  wire [WBB_DEPTH-1:0] wbb_lost_vec;
  wire                 wbb_byp_trk;
  wire                 wbb_byp_swb;
  wire                 wbb_byp_now;

  assign wbb_lost_vec    = wbb_lost_q | wbb_lost_now;
  assign wbb_prev_oh_trk = wbb_match_trk & wbb_newest_q;
  assign wbb_prev_oh_swb = wbb_match_swb & wbb_newest_q;

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_prev_enc_trk (
    .onehot_i(wbb_prev_oh_trk),
    .idx_o   (wbb_prev_idx_trk)
  );

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_prev_enc_swb (
    .onehot_i(wbb_prev_oh_swb),
    .idx_o   (wbb_prev_idx_swb)
  );

  assign wbb_in_line = in_sel_swb_i ? swb_line_i : trk_line_i;
  assign wbb_prev_oh = in_sel_swb_i ? wbb_prev_oh_swb : wbb_prev_oh_trk;
  assign wbb_prev_idx = in_sel_swb_i ? wbb_prev_idx_swb : wbb_prev_idx_trk;
  assign wbb_prev_hit = in_sel_swb_i ? |wbb_prev_oh_swb : |wbb_prev_oh_trk;
  assign wbb_prev_lost = in_sel_swb_i ? |(wbb_prev_oh_swb & wbb_lost_vec) :
      |(wbb_prev_oh_trk & wbb_lost_vec);

  // -------------------------------------------------------------------------
  // Lost lines. The newest entry of a line whose write is lost leaves the buffer (freed once
  // unpinned) and its line enters the lost-line record, which poisons later reads of the line
  // and the merge of its next write, and is cleared at that write's intake (the new entry
  // then answers reads, poisoned unless it enables all 64 bytes). With the record full the
  // entry is kept in the buffer as the line's lost newest entry, while fewer than KEEP_MAX
  // are kept; past that the port's lost lines can no longer be told apart: the record
  // overflow flag poisons every later read and merge of this port until reset.
  // -------------------------------------------------------------------------
  reg  [LOST_N-1:0] wbb_lr_valid_q;
  reg  [LOST_N-1:0] wbb_lr_valid_d;
  wire [LOST_N-1:0] wbb_lr_hit_trk;  // records of the tracker write's line
  wire [LOST_N-1:0] wbb_lr_hit_swb;  // of the full line's
  wire [LOST_N-1:0] wbb_lr_hit_rd;  // of the looked-up line
  wire [LOST_N-1:0] wbb_lr_alloc_oh;  // lowest free record
  wire              wbb_lr_hit_in;  // the accepted write's line is recorded lost
  wire              wbb_lr_room;
  reg  [LINE_W-1:0] wbb_lost_line;  // line of the entry lost now
  wire              wbb_lost_stay;  // it stays the newest of its line (no write replaces it)
  wire              wbb_lr_set;
  wire              wbb_keep;
  wire              wbb_ovf_set;
  wire              wbb_lost_out;  // the entry lost now leaves (record or overflow)
  reg               wbb_ovf_q;  // the record overflowed: every read is poisoned
  reg  [KEEP_W-1:0] wbb_kept_q;  // lost entries kept as the newest of their line
  reg  [KEEP_W-1:0] wbb_kept_d;
  wire              wbb_kept_out;  // a write replaces a kept lost entry now
  wire [FREE_W-1:0] wbb_free_cnt;
  reg               wbb_room_q;

  ehn_first_one #(
    .N(LOST_N)
  ) u_lr_first (
    .vec_i  (~wbb_lr_valid_q),
    .first_o(wbb_lr_alloc_oh),
    /* verilator lint_off PINCONNECTEMPTY */
    .above_o()                  // only the one-hot lowest bit is needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  integer lost_m;
  always @* begin
    wbb_lost_line = {LINE_W{1'b0}};
    for (lost_m = 0; lost_m < WBB_DEPTH; lost_m = lost_m + 1) begin
      wbb_lost_line = wbb_lost_line | ({LINE_W{wbb_lost_now[lost_m]}} &
                                       ent_line_o[lost_m*LINE_W+:LINE_W]);
    end
  end

  assign wbb_lr_room   = ~&wbb_lr_valid_q;
  assign wbb_lr_hit_in = in_sel_swb_i ? |wbb_lr_hit_swb : |wbb_lr_hit_trk;
  assign wbb_lost_stay = |wbb_lost_now && !(in_valid_i && |(wbb_prev_oh & wbb_lost_now));
  assign wbb_lr_set    = wbb_lost_stay && wbb_lr_room;
  assign wbb_keep      = wbb_lost_stay && !wbb_lr_room && (wbb_kept_q != KEEP_MAX);
  assign wbb_ovf_set   = wbb_lost_stay && !wbb_lr_room && (wbb_kept_q == KEEP_MAX);
  assign wbb_lost_out  = wbb_lr_set || wbb_ovf_set;
  assign wbb_kept_out  = in_valid_i && |(wbb_prev_oh & wbb_lost_q);

  genvar rec;
  generate
    for (rec = 0; rec < LOST_N; rec = rec + 1) begin : g_lr
      reg [LINE_W-1:0] line_q;

      assign wbb_lr_hit_trk[rec] = wbb_lr_valid_q[rec] && (line_q == trk_line_i);
      assign wbb_lr_hit_swb[rec] = wbb_lr_valid_q[rec] && (line_q == swb_line_i);
      assign wbb_lr_hit_rd[rec]  = wbb_lr_valid_q[rec] && (line_q == rd_line_i);

      // A record is set only for a line no write replaces in this cycle, so set and clear
      // never meet on one line.
      always @* begin
        wbb_lr_valid_d[rec] = wbb_lr_valid_q[rec];
        if (in_valid_i && (in_sel_swb_i ? wbb_lr_hit_swb[rec] : wbb_lr_hit_trk[rec])) begin
          wbb_lr_valid_d[rec] = 1'b0;
        end else if (wbb_lr_set && wbb_lr_alloc_oh[rec]) begin
          wbb_lr_valid_d[rec] = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (wbb_lr_set && wbb_lr_alloc_oh[rec]) begin
          line_q <= wbb_lost_line;
        end
      end
    end
  endgenerate

  always @* begin
    wbb_kept_d = wbb_kept_q;
    if (wbb_keep && !wbb_kept_out) begin
      wbb_kept_d = wbb_kept_q + KEEP_ONE;
    end else if (wbb_kept_out && !wbb_keep) begin
      wbb_kept_d = wbb_kept_q - KEEP_ONE;
    end
  end

  ehn_popcount #(
    .N(WBB_DEPTH)
  ) u_free_cnt (
    .vec_i(~wbb_valid_q),
    .cnt_o(wbb_free_cnt)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_lr_valid_q <= {LOST_N{1'b0}};
      wbb_ovf_q      <= 1'b0;
      wbb_kept_q     <= {KEEP_W{1'b0}};
      wbb_room_q     <= 1'b0;
    end else begin
      wbb_lr_valid_q <= wbb_lr_valid_d;
      wbb_ovf_q      <= wbb_ovf_q || wbb_ovf_set;
      wbb_kept_q     <= wbb_kept_d;
      wbb_room_q     <= (wbb_free_cnt >= FREE_ROOM);
    end
  end

  assign room_o    = wbb_room_q;
  assign rd_lost_o = |wbb_lr_hit_rd || wbb_ovf_q;

  // -------------------------------------------------------------------------
  // Intake stage A (t+1): the accepted write, and the RAM read of its older row
  // -------------------------------------------------------------------------
  reg                      wbb_a_valid_q;
  reg  [        IDX_W-1:0] wbb_a_idx_q;
  reg  [    WBB_DEPTH-1:0] wbb_a_oh_q;
  reg  [        IDX_W-1:0] wbb_a_prev_idx_q;
  reg  [       LINE_W-1:0] wbb_a_line_q;
  reg  [   EHN_LINE_W-1:0] wbb_a_data_q;
  reg  [EHN_LINE_BE_W-1:0] wbb_a_be_q;
  reg                      wbb_a_poison_q;
  reg                      wbb_a_late_q;  // the write's data and byte enables are on late_*
  reg                      wbb_a_prev_q;  // an older row is merged under the write
  reg                      wbb_a_lost_q;  // that row's write is lost
  reg                      wbb_a_byp_q;  // that row is the one stage B writes now
  wire                     wbb_a_rd;  // stage A reads the older row from the RAM

  // The older row is in stage A now, so stage B writes it in the cycle this write would read
  // it: the RAM cannot return it, and the row written then (last_row) stands in for it.
  assign wbb_byp_trk = wbb_a_valid_q && |(wbb_prev_oh_trk & wbb_a_oh_q);
  assign wbb_byp_swb = wbb_a_valid_q && |(wbb_prev_oh_swb & wbb_a_oh_q);
  assign wbb_byp_now = in_sel_swb_i ? wbb_byp_swb : wbb_byp_trk;

  assign wbb_a_rd    = wbb_a_valid_q && wbb_a_prev_q && !wbb_a_byp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_a_valid_q <= 1'b0;
    end else begin
      wbb_a_valid_q <= in_valid_i;
    end
  end

  always @(posedge clk) begin
    if (in_valid_i) begin
      wbb_a_idx_q      <= wbb_alloc_idx;
      wbb_a_oh_q       <= wbb_alloc_oh;
      wbb_a_prev_idx_q <= wbb_prev_idx;
      wbb_a_line_q     <= wbb_in_line;
      wbb_a_data_q     <= in_data_i;
      wbb_a_be_q       <= in_be_i;
      wbb_a_poison_q   <= in_poison_i;
      wbb_a_late_q     <= in_late_i;
      wbb_a_prev_q     <= wbb_prev_hit;
      wbb_a_lost_q     <= (wbb_prev_hit && wbb_prev_lost) || wbb_lr_hit_in || wbb_ovf_q;
      wbb_a_byp_q      <= wbb_prev_hit && wbb_byp_now;
    end
  end

  // -------------------------------------------------------------------------
  // Intake stage B (t+2): the new write's enabled bytes over the older row, row written
  // -------------------------------------------------------------------------
  reg                         wbb_b_valid_q;
  reg     [        IDX_W-1:0] wbb_b_idx_q;
  reg     [       LINE_W-1:0] wbb_b_line_q;
  reg     [   EHN_LINE_W-1:0] wbb_b_data_q;
  reg     [EHN_LINE_BE_W-1:0] wbb_b_be_q;
  reg                         wbb_b_poison_q;
  reg                         wbb_b_prev_q;
  reg                         wbb_b_lost_q;
  reg                         wbb_b_byp_q;
  reg     [        ROW_W-1:0] wbb_last_row_q;  // the row written in the previous cycle
  wire    [        ROW_W-1:0] wbb_old_row;
  wire    [   EHN_LINE_W-1:0] wbb_old_data;
  wire    [EHN_LINE_BE_W-1:0] wbb_old_be;
  wire                        wbb_old_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       LINE_W-1:0] wbb_old_line;  // same line as the new write
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [   EHN_LINE_W-1:0] wbb_new_data;
  wire    [EHN_LINE_BE_W-1:0] wbb_new_be;
  wire                        wbb_new_poison;
  wire    [        ROW_W-1:0] wbb_new_row;
  integer                     byte_m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_b_valid_q <= 1'b0;
    end else begin
      wbb_b_valid_q <= wbb_a_valid_q;
    end
  end

  always @(posedge clk) begin
    if (wbb_a_valid_q) begin
      wbb_b_idx_q    <= wbb_a_idx_q;
      wbb_b_line_q   <= wbb_a_line_q;
      wbb_b_data_q   <= wbb_a_late_q ? late_data_i : wbb_a_data_q;
      wbb_b_be_q     <= wbb_a_late_q ? late_be_i : wbb_a_be_q;
      wbb_b_poison_q <= wbb_a_poison_q;
      wbb_b_prev_q   <= wbb_a_prev_q;
      wbb_b_lost_q   <= wbb_a_lost_q;
      wbb_b_byp_q    <= wbb_a_byp_q;
    end
  end

  assign wbb_old_row = wbb_b_byp_q ? wbb_last_row_q : ram_rd_data_o;
  assign {wbb_old_line, wbb_old_poison, wbb_old_be, wbb_old_data} = wbb_old_row;

  always @* begin
    wbb_new_data = wbb_b_data_q;
    for (byte_m = 0; byte_m < EHN_LINE_BE_W; byte_m = byte_m + 1) begin
      if (wbb_b_prev_q && !wbb_b_be_q[byte_m]) begin
        wbb_new_data[byte_m*8+:8] = wbb_old_data[byte_m*8+:8];
      end
    end
  end

  assign wbb_new_be = wbb_b_be_q | ({EHN_LINE_BE_W{wbb_b_prev_q}} & wbb_old_be);
  // Older poisoned bytes stay in the merged line unless the new write covers every byte. Over
  // a lost row the line stays poisoned unless the merged row enables all 64 bytes (then the
  // write gives memory the whole line again).
  assign wbb_new_poison = wbb_b_poison_q | (wbb_b_prev_q & wbb_old_poison & ~(&wbb_b_be_q)) |
      (wbb_b_lost_q & ~(&wbb_new_be));
  assign wbb_new_row = {wbb_b_line_q, wbb_new_poison, wbb_new_be, wbb_new_data};

  always @(posedge clk) begin
    if (wbb_b_valid_q) begin
      wbb_last_row_q <= wbb_new_row;
    end
  end

  assign push_valid_o = wbb_b_valid_q;
  assign push_idx_o   = wbb_b_idx_q;

  // -------------------------------------------------------------------------
  // Row RAM and its read port (fixed priority: intake stage A, write channel, overlay; the
  // grants depend on registers of stage A only)
  // -------------------------------------------------------------------------
  wire             wbb_rd_en;
  wire [IDX_W-1:0] wbb_rd_addr;

  assign wch_rd_gnt_o = wch_rd_req_i && !wbb_a_rd;
  assign ovl_rd_gnt_o = ovl_rd_req_i && !wbb_a_rd && !wch_rd_req_i;
  assign wbb_rd_en    = wbb_a_rd || wch_rd_req_i || ovl_rd_req_i;
  assign wbb_rd_addr  = wbb_a_rd ? wbb_a_prev_idx_q : (wch_rd_req_i ? wch_rd_idx_i : ovl_rd_idx_i);

  ehn_ram_2p #(
    .DEPTH(WBB_DEPTH),
    .WIDTH(ROW_W)
  ) u_ram (
    .clk      (clk),
    .rd_en_i  (wbb_rd_en),
    .rd_addr_i(wbb_rd_addr),
    .rd_data_o(ram_rd_data_o),
    .wr_en_i  (wbb_b_valid_q),
    .wr_addr_i(wbb_b_idx_q),
    .wr_data_i(wbb_new_row)
  );

  // -------------------------------------------------------------------------
  // Per-entry CAM and state
  // -------------------------------------------------------------------------
  genvar ent;
  generate
    for (ent = 0; ent < WBB_DEPTH; ent = ent + 1) begin : g_ent
      reg  [LINE_W-1:0] line_q;
      reg  [ PIN_W-1:0] pin_q;
      reg  [ PIN_W-1:0] pin_d;
      reg               valid_d;
      reg               newest_d;
      reg               fin_d;
      reg               lost_d;
      wire              fin_now;
      wire              alloc;
      wire              pin_inc;
      wire              pin_dec;

      assign alloc              = in_valid_i && wbb_alloc_oh[ent];
      assign pin_inc            = rd_valid_i && wbb_rd_sel[ent];
      assign pin_dec            = pin_dec_valid_i && (pin_dec_idx_i == ent);
      assign fin_now            = fin_valid_i && (fin_idx_i == ent);
      assign wbb_lost_now[ent]  = fin_now && fin_lost_i;

      assign wbb_match_trk[ent] = wbb_valid_q[ent] && (line_q == trk_line_i);
      assign wbb_match_swb[ent] = wbb_valid_q[ent] && (line_q == swb_line_i);
      assign wbb_rd_sel[ent]    = wbb_valid_q[ent] && wbb_newest_q[ent] && (line_q == rd_line_i);

      // Pins: one per accepted read that was given this entry, released at its last beat.
      always @* begin
        pin_d = pin_q;
        if (alloc) begin
          pin_d = PIN_ZERO;
        end else begin
          pin_d = pin_q + (pin_inc ? PIN_ONE : PIN_ZERO) - (pin_dec ? PIN_ONE : PIN_ZERO);
        end
      end

      always @* begin
        fin_d = wbb_fin_q[ent];
        if (alloc) begin
          fin_d = 1'b0;
        end else if (fin_now) begin
          fin_d = 1'b1;
        end
      end

      always @* begin
        lost_d = wbb_lost_q[ent];
        if (alloc) begin
          lost_d = 1'b0;
        end else if (wbb_lost_now[ent]) begin
          lost_d = 1'b1;
        end
      end

      // Freed when the write has finished and no read uses the data or takes it now; a lost
      // entry only once it is no longer the newest of its line. From registered state, so the
      // pin count's adder is not in front of the free flag.
      always @* begin
        valid_d = wbb_valid_q[ent];
        if (alloc) begin
          valid_d = 1'b1;
        end else if (wbb_fin_q[ent] && (pin_q == PIN_ZERO) && !pin_inc &&
                     !(wbb_lost_q[ent] && wbb_newest_q[ent])) begin
          valid_d = 1'b0;
        end
      end

      always @* begin
        newest_d = wbb_newest_q[ent];
        if (alloc) begin
          newest_d = 1'b1;
        end else if ((in_valid_i && wbb_prev_oh[ent]) || (wbb_lost_out && wbb_lost_now[ent])) begin
          newest_d = 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wbb_valid_q[ent]  <= 1'b0;
          wbb_newest_q[ent] <= 1'b0;
          wbb_fin_q[ent]    <= 1'b0;
          wbb_lost_q[ent]   <= 1'b0;
          pin_q             <= PIN_ZERO;
        end else begin
          wbb_valid_q[ent]  <= valid_d;
          wbb_newest_q[ent] <= newest_d;
          wbb_fin_q[ent]    <= fin_d;
          wbb_lost_q[ent]   <= lost_d;
          pin_q             <= pin_d;
        end
      end

      // Datapath: written once, at allocation.
      always @(posedge clk) begin
        if (alloc) begin
          line_q <= wbb_in_line;
        end
      end

      assign ent_line_o[ent*LINE_W+:LINE_W] = line_q;

    end
  endgenerate

  // -------------------------------------------------------------------------
  // Read lookup result
  // -------------------------------------------------------------------------
  assign rd_hit_o     = |wbb_rd_sel;
  assign ent_newest_o = wbb_newest_q;
  assign ent_lost_o   = wbb_lost_q;

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_rd_hit_enc (
    .onehot_i(wbb_rd_sel),
    .idx_o   (rd_hit_idx_o)
  );

endmodule
