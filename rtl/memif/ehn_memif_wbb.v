// ehn_memif_wbb: write-back buffer of one memory port, WBB_DEPTH line entries.
// Line CAM, entry state and pin counts are flops; each entry's row {line, poison, byte
// enables, data} is a word of an ehn_ram_2p. A write accepted for this port in cycle t
// (in_valid_i) takes the lowest free entry, which answers read lookups from t+1; its row is
// written in t+1: its enabled bytes over the row of the newest older entry of the same line
// (read from the RAM in t, or taken from the row written in t), so the newest entry holds every
// buffered byte of its line. The entry is pushed to the write channel in t+1 (push_*). It
// waits (ent_blocked_o) until that older entry has finished (fin_*), and is freed once it has
// finished and no read holds a pin on it.
// Read lookup (rd_*): combinational compare with the newest entry of each line; an accepted
// read that hits pins the entry until pin_dec_* releases it.
// RAM read port: one reader per cycle by fixed priority: the intake's older-row read, the
// write channel (wch_rd_*), the read return's overlay (ovl_rd_*); ram_rd_data_o holds the
// granted reader's row in the next cycle.
// Handshakes: in_valid_i only while free_o (registered valid flags, ORed); events elsewhere.

module ehn_memif_wbb (
  clk,
  rst_n,
  cand_trk_i,
  cand_swb_i,
  trk_line_i,
  swb_line_i,
  in_valid_i,
  in_sel_swb_i,
  in_data_i,
  in_be_i,
  in_poison_i,
  free_o,
  rd_valid_i,
  rd_line_i,
  rd_hit_o,
  rd_hit_idx_o,
  pin_dec_valid_i,
  pin_dec_idx_i,
  push_valid_o,
  push_idx_o,
  fin_valid_i,
  fin_idx_i,
  ent_blocked_o,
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

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Writes offered for this port: the intake may take one (a tracker write, a forwarded line)
  input wire cand_trk_i;
  input wire cand_swb_i;
  input wire [LINE_W-1:0] trk_line_i;
  input wire [LINE_W-1:0] swb_line_i;
  // Write accepted for this port (handshake cycle): which input, and its data
  input wire in_valid_i;
  input wire in_sel_swb_i;
  input wire [EHN_LINE_W-1:0] in_data_i;
  input wire [EHN_LINE_BE_W-1:0] in_be_i;
  input wire in_poison_i;
  output wire free_o;  // an entry is free
  // Read lookup (rd_valid_i: the read is accepted for this port)
  input wire rd_valid_i;
  input wire [LINE_W-1:0] rd_line_i;
  output wire rd_hit_o;
  output wire [IDX_W-1:0] rd_hit_idx_o;
  // Pin release by the read return (the overlaid read's last beat)
  input wire pin_dec_valid_i;
  input wire [IDX_W-1:0] pin_dec_idx_i;
  // Entry written, to the write channel (cycle after the handshake)
  output wire push_valid_o;
  output wire [IDX_W-1:0] push_idx_o;
  // Entry finished (final B response) from the write channel
  input wire fin_valid_i;
  input wire [IDX_W-1:0] fin_idx_i;
  // Entry state for the write channel
  output wire [WBB_DEPTH-1:0] ent_blocked_o;  // waits for an older entry of its line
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
  reg  [WBB_DEPTH-1:0] wbb_fin_q;  // final B response received
  wire [WBB_DEPTH-1:0] wbb_alloc_oh;  // lowest free entry
  wire [    IDX_W-1:0] wbb_alloc_idx;
  wire                 wbb_any_free;
  wire [WBB_DEPTH-1:0] wbb_match_trk;  // valid entries of the tracker write's line
  wire [WBB_DEPTH-1:0] wbb_match_swb;  // valid entries of the forwarded line
  wire [WBB_DEPTH-1:0] wbb_in_match;  // valid entries of the accepted write's line
  wire [   LINE_W-1:0] wbb_in_line;
  wire [WBB_DEPTH-1:0] wbb_prev_oh;  // the newest of them (one-hot or zero)
  wire [    IDX_W-1:0] wbb_prev_idx;
  wire                 wbb_prev_hit;
  wire [WBB_DEPTH-1:0] wbb_fin_now;  // finish event of this cycle, one-hot or zero
  wire                 wbb_prev_done;  // the older entry has finished (or does now)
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

  assign wbb_any_free  = ~&wbb_valid_q;
  assign free_o        = wbb_any_free;

  // Both offered lines are compared with the entries in parallel; the grant selects the match
  // vector after the compare, so the intake arbiter is not in front of the CAM.
  assign wbb_in_line   = in_sel_swb_i ? swb_line_i : trk_line_i;
  assign wbb_in_match  = in_sel_swb_i ? wbb_match_swb : wbb_match_trk;
  assign wbb_prev_oh   = wbb_in_match & wbb_newest_q;
  assign wbb_prev_hit  = |wbb_prev_oh;
  assign wbb_prev_done = |(wbb_prev_oh & (wbb_fin_q | wbb_fin_now));

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_prev_enc (
    .onehot_i(wbb_prev_oh),
    .idx_o   (wbb_prev_idx)
  );

  // -------------------------------------------------------------------------
  // Intake register: the accepted write and its older row's source, for the row write in t+1
  // -------------------------------------------------------------------------
  reg                      wbb_int_valid_q;
  reg  [        IDX_W-1:0] wbb_int_idx_q;
  reg  [    WBB_DEPTH-1:0] wbb_int_oh_q;
  reg  [       LINE_W-1:0] wbb_int_line_q;
  reg  [   EHN_LINE_W-1:0] wbb_int_data_q;
  reg  [EHN_LINE_BE_W-1:0] wbb_int_be_q;
  reg                      wbb_int_poison_q;
  reg                      wbb_int_prev_q;  // an older row is merged under the write
  reg                      wbb_int_byp_q;  // that row is the one written in t (last_row)
  reg  [        ROW_W-1:0] wbb_last_row_q;  // the row written in the previous cycle
  wire                     wbb_byp_now;
  wire                     wbb_int_rd;  // the intake reads the older row from the RAM
  wire                     wbb_int_rsv;  // the RAM read port is kept for the intake

  // The older row is being written in this very cycle: the RAM cannot return it, the intake
  // register's merged row (captured as last_row) stands in for it.
  assign wbb_byp_now = wbb_int_valid_q && |(wbb_prev_oh & wbb_int_oh_q);
  assign wbb_int_rd = in_valid_i && wbb_prev_hit && !wbb_byp_now;
  // The other readers yield to an offered write that hits, whether or not the intake takes it
  // in this cycle; this keeps the intake arbiter out of their grant path. The offer needs a
  // free entry, so an offer that waits for one does not hold the RAM port.
  assign wbb_int_rsv = (cand_trk_i && |(wbb_match_trk & wbb_newest_q)) ||
      (cand_swb_i && |(wbb_match_swb & wbb_newest_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_int_valid_q <= 1'b0;
    end else begin
      wbb_int_valid_q <= in_valid_i;
    end
  end

  always @(posedge clk) begin
    if (in_valid_i) begin
      wbb_int_idx_q    <= wbb_alloc_idx;
      wbb_int_oh_q     <= wbb_alloc_oh;
      wbb_int_line_q   <= wbb_in_line;
      wbb_int_data_q   <= in_data_i;
      wbb_int_be_q     <= in_be_i;
      wbb_int_poison_q <= in_poison_i;
      wbb_int_prev_q   <= wbb_prev_hit;
      wbb_int_byp_q    <= wbb_prev_hit && wbb_byp_now;
    end
  end

  // -------------------------------------------------------------------------
  // Row merge (t+1): the new write's enabled bytes over the older row
  // -------------------------------------------------------------------------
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

  assign wbb_old_row = wbb_int_byp_q ? wbb_last_row_q : ram_rd_data_o;
  assign {wbb_old_line, wbb_old_poison, wbb_old_be, wbb_old_data} = wbb_old_row;

  always @* begin
    wbb_new_data = wbb_int_data_q;
    for (byte_m = 0; byte_m < EHN_LINE_BE_W; byte_m = byte_m + 1) begin
      if (wbb_int_prev_q && !wbb_int_be_q[byte_m]) begin
        wbb_new_data[byte_m*8+:8] = wbb_old_data[byte_m*8+:8];
      end
    end
  end

  assign wbb_new_be     = wbb_int_be_q | ({EHN_LINE_BE_W{wbb_int_prev_q}} & wbb_old_be);
  // Older poisoned bytes stay in the merged line unless the new write covers every byte.
  assign wbb_new_poison = wbb_int_poison_q | (wbb_int_prev_q & wbb_old_poison & ~(&wbb_int_be_q));
  assign wbb_new_row    = {wbb_int_line_q, wbb_new_poison, wbb_new_be, wbb_new_data};

  always @(posedge clk) begin
    if (wbb_int_valid_q) begin
      wbb_last_row_q <= wbb_new_row;
    end
  end

  assign push_valid_o = wbb_int_valid_q;
  assign push_idx_o   = wbb_int_idx_q;

  // -------------------------------------------------------------------------
  // Row RAM and its read port (fixed priority: intake, write channel, overlay)
  // -------------------------------------------------------------------------
  wire             wbb_rd_en;
  wire [IDX_W-1:0] wbb_rd_addr;

  assign wch_rd_gnt_o = wch_rd_req_i && !wbb_int_rsv;
  assign ovl_rd_gnt_o = ovl_rd_req_i && !wbb_int_rsv && !wch_rd_req_i;
  assign wbb_rd_en    = wbb_int_rd || wch_rd_req_i || ovl_rd_req_i;
  assign wbb_rd_addr  = wbb_int_rd ? wbb_prev_idx : (wch_rd_req_i ? wch_rd_idx_i : ovl_rd_idx_i);

  ehn_ram_2p #(
    .DEPTH(WBB_DEPTH),
    .WIDTH(ROW_W)
  ) u_ram (
    .clk      (clk),
    .rd_en_i  (wbb_rd_en),
    .rd_addr_i(wbb_rd_addr),
    .rd_data_o(ram_rd_data_o),
    .wr_en_i  (wbb_int_valid_q),
    .wr_addr_i(wbb_int_idx_q),
    .wr_data_i(wbb_new_row)
  );

  // -------------------------------------------------------------------------
  // Per-entry CAM and state
  // -------------------------------------------------------------------------
  genvar ent;
  generate
    for (ent = 0; ent < WBB_DEPTH; ent = ent + 1) begin : g_ent
      reg  [LINE_W-1:0] line_q;
      reg               blk_q;  // waits for entry prev_q to finish
      reg               blk_d;
      reg  [ IDX_W-1:0] prev_q;
      reg  [ PIN_W-1:0] pin_q;
      reg  [ PIN_W-1:0] pin_d;
      reg               valid_d;
      reg               newest_d;
      reg               fin_d;
      wire              alloc;
      wire              pin_inc;
      wire              pin_dec;

      assign alloc              = in_valid_i && wbb_alloc_oh[ent];
      assign pin_inc            = rd_valid_i && wbb_rd_sel[ent];
      assign pin_dec            = pin_dec_valid_i && (pin_dec_idx_i == ent);
      assign wbb_fin_now[ent]   = fin_valid_i && (fin_idx_i == ent);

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
        end else if (wbb_fin_now[ent]) begin
          fin_d = 1'b1;
        end
      end

      // Freed when the write has finished and no read still uses the data.
      always @* begin
        valid_d = wbb_valid_q[ent];
        if (alloc) begin
          valid_d = 1'b1;
        end else if (fin_d && (pin_d == PIN_ZERO)) begin
          valid_d = 1'b0;
        end
      end

      always @* begin
        newest_d = wbb_newest_q[ent];
        if (alloc) begin
          newest_d = 1'b1;
        end else if (in_valid_i && wbb_prev_oh[ent]) begin
          newest_d = 1'b0;
        end
      end

      // Blocking is set only at allocation and cleared by the older entry's finish.
      always @* begin
        blk_d = blk_q;
        if (alloc) begin
          blk_d = wbb_prev_hit && !wbb_prev_done;
        end else if (fin_valid_i && (fin_idx_i == prev_q)) begin
          blk_d = 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wbb_valid_q[ent]  <= 1'b0;
          wbb_newest_q[ent] <= 1'b0;
          wbb_fin_q[ent]    <= 1'b0;
          blk_q             <= 1'b0;
          pin_q             <= PIN_ZERO;
        end else begin
          wbb_valid_q[ent]  <= valid_d;
          wbb_newest_q[ent] <= newest_d;
          wbb_fin_q[ent]    <= fin_d;
          blk_q             <= blk_d;
          pin_q             <= pin_d;
        end
      end

      // Datapath: written once, at allocation.
      always @(posedge clk) begin
        if (alloc) begin
          line_q <= wbb_in_line;
          prev_q <= wbb_prev_idx;
        end
      end

      assign ent_line_o[ent*LINE_W+:LINE_W] = line_q;
      assign ent_blocked_o[ent]             = blk_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Read lookup result
  // -------------------------------------------------------------------------
  assign rd_hit_o = |wbb_rd_sel;

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_rd_hit_enc (
    .onehot_i(wbb_rd_sel),
    .idx_o   (rd_hit_idx_o)
  );

endmodule
