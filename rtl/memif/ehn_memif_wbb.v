// ehn_memif_wbb: write-back buffer of the memory interface, WBB_DEPTH line entries in flops.
// Write intake, one write per cycle from two inputs arbitrated round robin (ehn_rr_arb): the
// tracker's wr_* (line read from the ingress write-data slot, wd_rd_* select it
// combinationally) and direct transfer's swb_* (a whole forwarded line, all bytes enabled).
// In the handshake cycle the line is merged over the newest entry of the same line and stored
// in the lowest free entry; from the next cycle it is visible to read lookups. For wr_* only,
// wd_rel_* and wr_done_* pulse one cycle later. Both readies are low when every entry is used.
// Read lookup: rd_line_i is compared with every entry (combinational); the hit is the newest
// entry of that line. A hit pins the entry until its forwarded beats or overlaid read data
// have been delivered; an entry is freed once its B response is in and it has no pins.
// Ordering: an entry waits (ent_blocked_o) until every older entry of its line has its B, so
// memory receives writes of one line in acceptance order.
// Latency: lookup combinational; a write is visible one cycle after its handshake.

module ehn_memif_wbb (
  clk,
  rst_n,
  wr_valid_i,
  wr_ready_o,
  wr_trk_i,
  wr_line_i,
  wr_port_i,
  wr_slot_i,
  swb_valid_i,
  swb_ready_o,
  swb_line_i,
  swb_data_i,
  swb_poison_i,
  wd_rd_port_o,
  wd_rd_slot_o,
  wd_rd_data_i,
  wd_rd_be_i,
  wd_rd_poison_i,
  wd_rel_valid_o,
  wd_rel_port_o,
  wd_rel_slot_o,
  wr_done_valid_o,
  wr_done_trk_o,
  alloc_valid_o,
  alloc_idx_o,
  alloc_line_o,
  rd_line_i,
  rd_hit_o,
  rd_hit_idx_o,
  rd_hit_full_o,
  pin_inc_i,
  pin_dec_fwd_i,
  pin_dec_ovl_i,
  b_done_i,
  ent_line_o,
  ent_data_o,
  ent_be_o,
  ent_poison_o,
  ent_blocked_o
);

  parameter TRK_DEPTH = 128;  // tracker entries
  parameter PA_W = 40;  // physical address width
  parameter WBB_DEPTH = 8;  // buffer entries, power of 2

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam IDX_W = (WBB_DEPTH > 1) ? $clog2(WBB_DEPTH) : 1;
  // A pin count never exceeds the number of reads in flight, at most TRK_DEPTH.
  localparam PIN_W = TRK_W + 1;
  localparam [PIN_W-1:0] PIN_ZERO = {PIN_W{1'b0}};
  localparam [PIN_W-1:0] PIN_ONE = {{(PIN_W - 1) {1'b0}}, 1'b1};

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Write request from the tracker
  input wire wr_valid_i;
  output wire wr_ready_o;
  input wire [TRK_W-1:0] wr_trk_i;
  input wire [LINE_W-1:0] wr_line_i;
  input wire [CCP_PORT_W-1:0] wr_port_i;
  input wire [CCP_WD_SLOT_W-1:0] wr_slot_i;
  // Write-back of a forwarded line from direct transfer (all bytes enabled)
  input wire swb_valid_i;
  output wire swb_ready_o;
  input wire [LINE_W-1:0] swb_line_i;
  input wire [EHN_LINE_W-1:0] swb_data_i;
  input wire swb_poison_i;
  // Write-data slot read port (combinational select, data in the same cycle)
  output wire [CCP_PORT_W-1:0] wd_rd_port_o;
  output wire [CCP_WD_SLOT_W-1:0] wd_rd_slot_o;
  input wire [EHN_LINE_W-1:0] wd_rd_data_i;
  input wire [EHN_LINE_BE_W-1:0] wd_rd_be_i;
  input wire wd_rd_poison_i;
  // Slot release and write done, one cycle after the handshake
  output wire wd_rel_valid_o;
  output wire [CCP_PORT_W-1:0] wd_rel_port_o;
  output wire [CCP_WD_SLOT_W-1:0] wd_rel_slot_o;
  output wire wr_done_valid_o;
  output wire [TRK_W-1:0] wr_done_trk_o;
  // Entry allocated in this cycle (to the write channel of the line's memory port)
  output wire alloc_valid_o;
  output wire [IDX_W-1:0] alloc_idx_o;
  output wire [LINE_W-1:0] alloc_line_o;  // line of the accepted write
  // Read lookup
  input wire [LINE_W-1:0] rd_line_i;
  output wire rd_hit_o;
  output wire [IDX_W-1:0] rd_hit_idx_o;
  output wire rd_hit_full_o;  // every byte enable set
  input wire pin_inc_i;  // the looked-up read is accepted
  input wire [WBB_DEPTH-1:0] pin_dec_fwd_i;  // forwarded line delivered
  input wire [WBB_DEPTH-1:0] pin_dec_ovl_i;  // overlaid read delivered
  // B responses received, one bit per entry
  input wire [WBB_DEPTH-1:0] b_done_i;
  // Entry contents for the write channels and the read-data return
  output wire [WBB_DEPTH*LINE_W-1:0] ent_line_o;
  output wire [WBB_DEPTH*EHN_LINE_W-1:0] ent_data_o;
  output wire [WBB_DEPTH*EHN_LINE_BE_W-1:0] ent_be_o;
  output wire [WBB_DEPTH-1:0] ent_poison_o;
  output wire [WBB_DEPTH-1:0] ent_blocked_o;  // an older same-line write lacks B

  generate
    if (WBB_DEPTH < 2 || (1 << IDX_W) != WBB_DEPTH) begin : g_bad_depth
      $error("ehn_memif_wbb: WBB_DEPTH must be a power of 2, at least 2");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Entry state
  // -------------------------------------------------------------------------
  reg  [WBB_DEPTH-1:0] wbb_valid_q;  // entry in use
  reg  [WBB_DEPTH-1:0] wbb_newest_q;  // newest entry of its line
  reg  [WBB_DEPTH-1:0] wbb_bdone_q;  // B response received
  reg  [WBB_DEPTH-1:0] wbb_full_q;  // all 64 byte enables set
  wire [WBB_DEPTH-1:0] wbb_free;
  wire [WBB_DEPTH-1:0] wbb_alloc_oh;
  wire                 wbb_any_free;
  wire                 wbb_wr_fire;  // a write (either input) is accepted
  wire                 wbb_trk_fire;  // the tracker's write is accepted
  wire [WBB_DEPTH-1:0] wbb_wr_match;  // valid entries of the written line
  wire [WBB_DEPTH-1:0] wbb_match_trk;  // valid entries of wr_line_i
  wire [WBB_DEPTH-1:0] wbb_match_swb;  // valid entries of swb_line_i
  wire [WBB_DEPTH-1:0] wbb_wr_prev;  // the newest of them (one-hot or zero)
  wire [WBB_DEPTH-1:0] wbb_rd_sel;  // newest entry of the looked-up line
  wire [WBB_DEPTH-1:0] wbb_wr_blk;  // older same-line entries still waiting for B

  assign wbb_free = ~wbb_valid_q;

  // -------------------------------------------------------------------------
  // Intake arbitration: one write per cycle; when both inputs wait they alternate. A ready
  // depends on the other input's valid (both come from registers of their units).
  // -------------------------------------------------------------------------
  wire [1:0] wbb_in_gnt;  // [0]: tracker write, [1]: forwarded line
  /* verilator lint_off UNUSEDSIGNAL */
  wire       wbb_in_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire       wbb_sel_swb;

  ehn_rr_arb #(
    .N(2)
  ) u_in_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    ({swb_valid_i, wr_valid_i}),
    .take_i   (wbb_any_free),
    .gnt_o    (wbb_in_gnt),
    .gnt_idx_o(wbb_in_gnt_idx)
  );

  assign wr_ready_o   = wbb_any_free && !wbb_in_gnt[1];
  assign swb_ready_o  = wbb_any_free && !wbb_in_gnt[0];
  assign wbb_trk_fire = wr_valid_i && wr_ready_o;
  assign wbb_sel_swb  = wbb_in_gnt[1];
  assign wbb_wr_fire  = wbb_any_free && |wbb_in_gnt;

  // Lowest free entry. The free vector is registered, so wr_ready_o is an OR of flops.
  ehn_first_one #(
    .N(WBB_DEPTH)
  ) u_alloc_first (
    .vec_i  (wbb_free),
    .first_o(wbb_alloc_oh),
    /* verilator lint_off PINCONNECTEMPTY */
    .above_o()               // only the one-hot lowest bit is needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ehn_prio_enc #(
    .N(WBB_DEPTH)
  ) u_alloc_enc (
    .req_i  (wbb_free),
    .valid_o(wbb_any_free),
    .idx_o  (alloc_idx_o)
  );

  assign alloc_valid_o = wbb_wr_fire;

  // The accepted write's fields. Both lines are compared with the entries in parallel and the
  // match vector is selected after, so the grant is not in front of the compare.
  wire [       LINE_W-1:0] wbb_in_line;
  wire [   EHN_LINE_W-1:0] wbb_in_data;
  wire [EHN_LINE_BE_W-1:0] wbb_in_be;
  wire                     wbb_in_poison;

  assign wbb_in_line   = wbb_sel_swb ? swb_line_i : wr_line_i;
  assign wbb_in_data   = wbb_sel_swb ? swb_data_i : wd_rd_data_i;
  assign wbb_in_be     = wbb_sel_swb ? {EHN_LINE_BE_W{1'b1}} : wd_rd_be_i;
  assign wbb_in_poison = wbb_sel_swb ? swb_poison_i : wd_rd_poison_i;
  assign wbb_wr_match  = wbb_sel_swb ? wbb_match_swb : wbb_match_trk;
  assign alloc_line_o  = wbb_in_line;

  // The slot select is the tracker's registered request, passed straight to the ingress.
  assign wd_rd_port_o  = wr_port_i;
  assign wd_rd_slot_o  = wr_slot_i;

  // -------------------------------------------------------------------------
  // Merge of the written line over the newest buffered entry of the same line, so the newest
  // entry always holds every buffered byte of its line (forwarding needs only that entry).
  // -------------------------------------------------------------------------
  reg     [   EHN_LINE_W-1:0] wbb_prev_data;
  reg     [EHN_LINE_BE_W-1:0] wbb_prev_be;
  reg                         wbb_prev_poison;
  reg     [   EHN_LINE_W-1:0] wbb_new_data;
  wire    [EHN_LINE_BE_W-1:0] wbb_new_be;
  wire                        wbb_new_poison;
  wire                        wbb_new_full;
  integer                     ent_m;
  integer                     byte_m;

  always @* begin
    wbb_prev_data   = {EHN_LINE_W{1'b0}};
    wbb_prev_be     = {EHN_LINE_BE_W{1'b0}};
    wbb_prev_poison = 1'b0;
    for (ent_m = 0; ent_m < WBB_DEPTH; ent_m = ent_m + 1) begin
      wbb_prev_data   = wbb_prev_data |
                        ({EHN_LINE_W{wbb_wr_prev[ent_m]}} &
                         ent_data_o[ent_m*EHN_LINE_W +: EHN_LINE_W]);
      wbb_prev_be     = wbb_prev_be |
                        ({EHN_LINE_BE_W{wbb_wr_prev[ent_m]}} &
                         ent_be_o[ent_m*EHN_LINE_BE_W +: EHN_LINE_BE_W]);
      wbb_prev_poison = wbb_prev_poison | (wbb_wr_prev[ent_m] & ent_poison_o[ent_m]);
    end
  end

  always @* begin
    wbb_new_data = wbb_in_data;
    for (byte_m = 0; byte_m < EHN_LINE_BE_W; byte_m = byte_m + 1) begin
      if (!wbb_in_be[byte_m]) begin
        wbb_new_data[byte_m*8+:8] = wbb_prev_data[byte_m*8+:8];
      end
    end
  end

  assign wbb_new_be     = wbb_in_be | wbb_prev_be;
  assign wbb_new_full   = &wbb_new_be;
  // Older poisoned bytes stay in the merged line unless the new write covers every byte.
  assign wbb_new_poison = wbb_in_poison | (wbb_prev_poison & ~(&wbb_in_be));
  assign wbb_wr_prev    = wbb_wr_match & wbb_newest_q;
  // An older entry whose B arrives in this cycle no longer blocks the new one.
  assign wbb_wr_blk     = wbb_wr_match & ~wbb_bdone_q & ~b_done_i;

  // -------------------------------------------------------------------------
  // Per-entry registers
  // -------------------------------------------------------------------------
  genvar ent;
  generate
    for (ent = 0; ent < WBB_DEPTH; ent = ent + 1) begin : g_ent
      reg  [       LINE_W-1:0] line_q;
      reg  [   EHN_LINE_W-1:0] data_q;
      reg  [EHN_LINE_BE_W-1:0] be_q;
      reg                      poison_q;
      reg  [    WBB_DEPTH-1:0] blk_q;
      reg  [    WBB_DEPTH-1:0] blk_d;
      reg  [        PIN_W-1:0] pin_q;
      reg  [        PIN_W-1:0] pin_d;
      reg                      valid_d;
      reg                      newest_d;
      reg                      bdone_d;
      reg                      full_d;
      wire                     alloc;
      wire                     pin_inc;

      assign alloc              = wbb_wr_fire && wbb_alloc_oh[ent];
      assign pin_inc            = pin_inc_i && wbb_rd_sel[ent];

      assign wbb_match_trk[ent] = wbb_valid_q[ent] && (line_q == wr_line_i);
      assign wbb_match_swb[ent] = wbb_valid_q[ent] && (line_q == swb_line_i);
      assign wbb_rd_sel[ent]    = wbb_valid_q[ent] && wbb_newest_q[ent] && (line_q == rd_line_i);

      // Pins: one per accepted read that was given this entry, released on delivery.
      always @* begin
        pin_d = pin_q;
        if (alloc) begin
          pin_d = PIN_ZERO;
        end else begin
          pin_d = pin_q + (pin_inc ? PIN_ONE : PIN_ZERO)
                        - (pin_dec_fwd_i[ent] ? PIN_ONE : PIN_ZERO)
                        - (pin_dec_ovl_i[ent] ? PIN_ONE : PIN_ZERO);
        end
      end

      always @* begin
        bdone_d = wbb_bdone_q[ent];
        if (alloc) begin
          bdone_d = 1'b0;
        end else if (b_done_i[ent]) begin
          bdone_d = 1'b1;
        end
      end

      // Freed when the write is complete in memory and no read still uses the data.
      always @* begin
        valid_d = wbb_valid_q[ent];
        if (alloc) begin
          valid_d = 1'b1;
        end else if (bdone_d && (pin_d == PIN_ZERO)) begin
          valid_d = 1'b0;
        end
      end

      always @* begin
        newest_d = wbb_newest_q[ent];
        if (alloc) begin
          newest_d = 1'b1;
        end else if (wbb_wr_fire && wbb_wr_match[ent]) begin
          newest_d = 1'b0;
        end
      end

      always @* begin
        full_d = wbb_full_q[ent];
        if (alloc) begin
          full_d = wbb_new_full;
        end
      end

      always @* begin
        blk_d = blk_q & ~b_done_i;
        if (alloc) begin
          blk_d = wbb_wr_blk;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wbb_valid_q[ent]  <= 1'b0;
          wbb_newest_q[ent] <= 1'b0;
          wbb_bdone_q[ent]  <= 1'b0;
          wbb_full_q[ent]   <= 1'b0;
          blk_q             <= {WBB_DEPTH{1'b0}};
          pin_q             <= PIN_ZERO;
        end else begin
          wbb_valid_q[ent]  <= valid_d;
          wbb_newest_q[ent] <= newest_d;
          wbb_bdone_q[ent]  <= bdone_d;
          wbb_full_q[ent]   <= full_d;
          blk_q             <= blk_d;
          pin_q             <= pin_d;
        end
      end

      // Datapath: written once, at allocation.
      always @(posedge clk) begin
        if (alloc) begin
          line_q   <= wbb_in_line;
          data_q   <= wbb_new_data;
          be_q     <= wbb_new_be;
          poison_q <= wbb_new_poison;
        end
      end

      assign ent_line_o[ent*LINE_W+:LINE_W]             = line_q;
      assign ent_data_o[ent*EHN_LINE_W+:EHN_LINE_W]     = data_q;
      assign ent_be_o[ent*EHN_LINE_BE_W+:EHN_LINE_BE_W] = be_q;
      assign ent_poison_o[ent]                          = poison_q;
      assign ent_blocked_o[ent]                         = |blk_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Read lookup result
  // -------------------------------------------------------------------------
  assign rd_hit_o      = |wbb_rd_sel;
  assign rd_hit_full_o = |(wbb_rd_sel & wbb_full_q);

  ehn_onehot_enc #(
    .N(WBB_DEPTH)
  ) u_rd_hit_enc (
    .onehot_i(wbb_rd_sel),
    .idx_o   (rd_hit_idx_o)
  );

  // -------------------------------------------------------------------------
  // Slot release and write-done pulses, registered: tracker writes only (a forwarded line
  // holds no slot; direct transfer reports its write-back itself)
  // -------------------------------------------------------------------------
  reg                     wbb_rel_valid_q;
  reg [   CCP_PORT_W-1:0] wbb_rel_port_q;
  reg [CCP_WD_SLOT_W-1:0] wbb_rel_slot_q;
  reg [        TRK_W-1:0] wbb_done_trk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_rel_valid_q <= 1'b0;
    end else begin
      wbb_rel_valid_q <= wbb_trk_fire;
    end
  end

  always @(posedge clk) begin
    if (wbb_trk_fire) begin
      wbb_rel_port_q <= wr_port_i;
      wbb_rel_slot_q <= wr_slot_i;
      wbb_done_trk_q <= wr_trk_i;
    end
  end

  assign wd_rel_valid_o  = wbb_rel_valid_q;
  assign wd_rel_port_o   = wbb_rel_port_q;
  assign wd_rel_slot_o   = wbb_rel_slot_q;
  assign wr_done_valid_o = wbb_rel_valid_q;
  assign wr_done_trk_o   = wbb_done_trk_q;

endmodule
