// ehn_memif_rret: read-data return of one memory port, AXI R and forwarded lines to md_*.
// Two sources share the port's md stream, one whole line (two beats, beat 0 first) at a
// time: R beats from AXI, and lines forwarded from the write-back buffer (queued as {trk,
// entry} in FWDQ_DEPTH entries). A forward starts at a line boundary; after each forwarded
// line R has priority for one cycle, so neither source starves the other. An R beat whose
// read hit a partially written buffer entry (ovl_hit_i) takes that entry's enabled bytes
// over the memory data. md_poison: RRESP SLVERR or DECERR, or poisoned buffer data.
// The md stream register is a two-entry skid buffer: md_* are registers, RREADY is the
// registered skid-entry-empty flag gated by state registers (no path from md_ready_i or
// RVALID to RREADY). Latency: an R beat accepted in cycle t is on md_valid_o in t+1.
// The slave must not interleave R beats of different IDs: beats are counted, not matched.

module ehn_memif_rret (
  clk,
  rst_n,
  fwd_valid_i,
  fwd_ready_o,
  fwd_trk_i,
  fwd_idx_i,
  ent_data_i,
  ent_be_i,
  ent_poison_i,
  ovl_trk_o,
  ovl_hit_i,
  ovl_idx_i,
  ovl_clr_o,
  pin_dec_fwd_o,
  pin_dec_ovl_o,
  r_err_o,
  mem_rid_i,
  mem_rdata_i,
  mem_rresp_i,
  mem_rlast_i,
  mem_rvalid_i,
  mem_rready_o,
  md_valid_o,
  md_ready_i,
  md_trk_o,
  md_beat_o,
  md_data_o,
  md_poison_o
);

  parameter TRK_DEPTH = 128;  // tracker entries
  parameter WBB_DEPTH = 8;  // write-back buffer entries, power of 2
  parameter FWDQ_DEPTH = 4;  // forward queue entries

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam IDX_W = (WBB_DEPTH > 1) ? $clog2(WBB_DEPTH) : 1;
  localparam FQ_W = TRK_W + IDX_W;  // {trk, entry}
  localparam MD_W = TRK_W + EHN_BEAT_IDX_W + EHN_BEAT_W + 1;  // {trk, beat, data, poison}

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Forward requests: read answered from buffer entry fwd_idx_i
  input wire fwd_valid_i;
  output wire fwd_ready_o;
  input wire [TRK_W-1:0] fwd_trk_i;
  input wire [IDX_W-1:0] fwd_idx_i;
  // Write-back buffer contents
  input wire [WBB_DEPTH*EHN_LINE_W-1:0] ent_data_i;
  input wire [WBB_DEPTH*EHN_LINE_BE_W-1:0] ent_be_i;
  input wire [WBB_DEPTH-1:0] ent_poison_i;
  // Overlay table lookup by RID, and release after the read's last beat
  output wire [TRK_W-1:0] ovl_trk_o;
  input wire ovl_hit_i;
  input wire [IDX_W-1:0] ovl_idx_i;
  output wire ovl_clr_o;
  // Pin releases (one-hot entry) and R error pulse
  output wire [WBB_DEPTH-1:0] pin_dec_fwd_o;
  output wire [WBB_DEPTH-1:0] pin_dec_ovl_o;
  output wire r_err_o;
  // AXI4 R channel
  input wire [MEM_ID_W-1:0] mem_rid_i;
  input wire [EHN_BEAT_W-1:0] mem_rdata_i;
  input wire [AXI_RESP_W-1:0] mem_rresp_i;
  input wire mem_rlast_i;
  input wire mem_rvalid_i;
  output wire mem_rready_o;
  // Read-data stream to direct transfer
  output wire md_valid_o;
  input wire md_ready_i;
  output wire [TRK_W-1:0] md_trk_o;
  output wire md_beat_o;
  output wire [EHN_BEAT_W-1:0] md_data_o;
  output wire md_poison_o;

  // -------------------------------------------------------------------------
  // Forward queue
  // -------------------------------------------------------------------------
  wire             rr_fq_valid;
  wire [ FQ_W-1:0] rr_fq_data;
  wire [TRK_W-1:0] rr_fq_trk;
  wire [IDX_W-1:0] rr_fq_idx;
  wire             rr_fq_pop;

  ehn_fifo #(
    .WIDTH(FQ_W),
    .DEPTH(FWDQ_DEPTH)
  ) u_fwd_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (fwd_valid_i),
    .in_ready_o (fwd_ready_o),
    .in_data_i  ({fwd_trk_i, fwd_idx_i}),
    .out_valid_o(rr_fq_valid),
    .out_ready_i(rr_fq_pop),
    .out_data_o (rr_fq_data),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()                         // occupancy not needed: in_ready_o is the full flag
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {rr_fq_trk, rr_fq_idx} = rr_fq_data;

  // -------------------------------------------------------------------------
  // Line-granular arbitration between R and forwarded lines
  // -------------------------------------------------------------------------
  reg  rr_r_mid_q;  // R beat 0 passed, beat 1 pending
  reg  rr_r_mid_d;
  reg  rr_f_mid_q;  // forwarded beat 0 passed, beat 1 pending
  reg  rr_f_mid_d;
  reg  rr_r_turn_q;  // R has priority at this line boundary
  reg  rr_r_turn_d;
  wire rr_skid_ready;  // registered in the skid buffer
  wire rr_f_start;
  wire rr_f_go;
  wire rr_r_fire;

  assign rr_f_start   = rr_fq_valid && !rr_f_mid_q && !rr_r_mid_q && !rr_r_turn_q;
  assign rr_f_go      = rr_skid_ready && (rr_f_mid_q || rr_f_start);
  assign mem_rready_o = rr_skid_ready && !rr_f_mid_q && !rr_f_start;
  assign rr_r_fire    = mem_rvalid_i && mem_rready_o;
  assign rr_fq_pop    = rr_f_go && rr_f_mid_q;

  always @* begin
    rr_r_mid_d = rr_r_mid_q;
    if (rr_r_fire) begin
      rr_r_mid_d = !rr_r_mid_q;
    end
  end

  always @* begin
    rr_f_mid_d = rr_f_mid_q;
    if (rr_f_go) begin
      rr_f_mid_d = !rr_f_mid_q;
    end
  end

  // The R window opens after a forwarded line and closes after one cycle the skid could take
  // a beat in: if R had a beat then, it holds the stream until its line is done.
  always @* begin
    rr_r_turn_d = rr_r_turn_q && !rr_skid_ready;
    if (rr_fq_pop) begin
      rr_r_turn_d = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_r_mid_q  <= 1'b0;
      rr_f_mid_q  <= 1'b0;
      rr_r_turn_q <= 1'b0;
    end else begin
      rr_r_mid_q  <= rr_r_mid_d;
      rr_f_mid_q  <= rr_f_mid_d;
      rr_r_turn_q <= rr_r_turn_d;
    end
  end

  // -------------------------------------------------------------------------
  // Beat data: one buffer-entry select shared by forwarding and overlay
  // -------------------------------------------------------------------------
  wire    [        IDX_W-1:0] rr_ent_idx;
  wire                        rr_ent_beat;
  wire    [   EHN_LINE_W-1:0] rr_ent_line;
  wire    [EHN_LINE_BE_W-1:0] rr_ent_line_be;
  wire    [   EHN_BEAT_W-1:0] rr_ent_data;
  wire    [EHN_BEAT_BE_W-1:0] rr_ent_be;
  wire                        rr_ent_poison;
  reg     [   EHN_BEAT_W-1:0] rr_r_data;
  wire                        rr_r_poison;
  wire    [         MD_W-1:0] rr_skid_in;
  wire    [         MD_W-1:0] rr_skid_out;
  integer                     byte_m;

  assign rr_ent_idx = rr_f_go ? rr_fq_idx : ovl_idx_i;
  assign rr_ent_beat = rr_f_go ? rr_f_mid_q : rr_r_mid_q;
  assign rr_ent_line = ent_data_i[rr_ent_idx*EHN_LINE_W+:EHN_LINE_W];
  assign rr_ent_line_be = ent_be_i[rr_ent_idx*EHN_LINE_BE_W+:EHN_LINE_BE_W];
  assign rr_ent_data    = rr_ent_beat ? rr_ent_line[EHN_LINE_W-1:EHN_BEAT_W]
                                      : rr_ent_line[EHN_BEAT_W-1:0];
  assign rr_ent_be      = rr_ent_beat ? rr_ent_line_be[EHN_LINE_BE_W-1:EHN_BEAT_BE_W]
                                      : rr_ent_line_be[EHN_BEAT_BE_W-1:0];
  assign rr_ent_poison = ent_poison_i[rr_ent_idx];

  // Overlay: bytes written by a buffered (partial) write replace the memory bytes. The
  // memory bytes the write does not cover are the same before and after it.
  always @* begin
    rr_r_data = mem_rdata_i;
    for (byte_m = 0; byte_m < EHN_BEAT_BE_W; byte_m = byte_m + 1) begin
      if (ovl_hit_i && rr_ent_be[byte_m]) begin
        rr_r_data[byte_m*8+:8] = rr_ent_data[byte_m*8+:8];
      end
    end
  end

  assign rr_r_poison = mem_rresp_i[1] || (ovl_hit_i && rr_ent_poison);

  assign rr_skid_in = rr_f_go ? {rr_fq_trk, rr_f_mid_q, rr_ent_data, rr_ent_poison}
                              : {mem_rid_i[TRK_W-1:0], rr_r_mid_q, rr_r_data, rr_r_poison};

  ehn_skid #(
    .WIDTH(MD_W)
  ) u_md_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rr_f_go || rr_r_fire),
    .in_ready_o (rr_skid_ready),
    .in_data_i  (rr_skid_in),
    .out_valid_o(md_valid_o),
    .out_ready_i(md_ready_i),
    .out_data_o (rr_skid_out)
  );

  assign {md_trk_o, md_beat_o, md_data_o, md_poison_o} = rr_skid_out;

  // -------------------------------------------------------------------------
  // Overlay lookup and release, pin releases, error pulse
  // -------------------------------------------------------------------------
  assign ovl_trk_o                                     = mem_rid_i[TRK_W-1:0];
  assign ovl_clr_o                                     = rr_r_fire && rr_r_mid_q && ovl_hit_i;
  assign r_err_o                                       = rr_r_fire && mem_rresp_i[1];

  genvar ent;
  generate
    for (ent = 0; ent < WBB_DEPTH; ent = ent + 1) begin : g_pin
      assign pin_dec_fwd_o[ent] = rr_fq_pop && (rr_fq_idx == ent);
      assign pin_dec_ovl_o[ent] = ovl_clr_o && (ovl_idx_i == ent);
    end
  endgenerate

  // Unused: RID bits above the tracker index (zero for tracker reads), RRESP[0] (OKAY and
  // EXOKAY are both success), RLAST (beats are counted; ARLEN is always 1).
  wire rr_unused;
  assign rr_unused = ^{mem_rid_i[MEM_ID_W-1:TRK_W], mem_rresp_i[0], mem_rlast_i};

endmodule
