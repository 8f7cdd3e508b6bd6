// ehn_memif_rret: read-data return of one memory port, AXI R to the md_* stream.
// R input register: a two-entry ehn_skid takes R straight from the port; RREADY is its
// registered "free" flag. ID stage: the head beat's RID selects its ID's state (outstanding on
// this port, beat count, overlay record), kept per tracker entry and set when a read is
// accepted (set_*). A beat whose RID names no outstanding read, or whose RLAST differs from
// its beat count, is dropped and reported (MIF_FLT_R_STRAY). A beat with an overlay record
// reads its buffer entry's row (ovl_rd_*, waiting while another reader has the RAM port). The
// last beat clears the ID's state and, a cycle later, releases the pin (pin_dec_*). Merge
// stage: the row's enabled bytes of the beat's half replace the memory bytes; the beat enters
// a three-beat md queue, for which the ID stage reserves room. md_poison per beat: RRESP
// SLVERR or DECERR unless the row enables all 32 bytes of the beat, or a poisoned row, or a
// lost entry (ent_lost_i), or a line recorded lost when the read was accepted (set_lost_i).
// Beats of different IDs keep the R order.
// Latency: an R beat accepted in cycle t is on md_valid_o in t+3 when no beat waits ahead.
// Handshakes: R and md valid/ready; no path from md_ready_i to RREADY.

module ehn_memif_rret (
  clk,
  rst_n,
  set_valid_i,
  set_trk_i,
  set_ovl_i,
  set_ovl_idx_i,
  set_lost_i,
  ent_lost_i,
  ovl_rd_req_o,
  ovl_rd_idx_o,
  ovl_rd_gnt_i,
  ram_rd_data_i,
  pin_dec_valid_o,
  pin_dec_idx_o,
  flt_valid_o,
  flt_kind_o,
  flt_id_o,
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
  md_last_o,
  md_data_o,
  md_poison_o
);

  parameter TRK_DEPTH = 128;  // tracker entries (read IDs)
  parameter PA_W = 40;  // physical address width
  parameter WBB_DEPTH = 64;  // write-back buffer entries of this port

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam IDX_W = $clog2(WBB_DEPTH);
  localparam ROW_W = LINE_W + 1 + EHN_LINE_BE_W + EHN_LINE_W;
  localparam R_W = MEM_ID_W + EHN_BEAT_W + AXI_RESP_W + 1;  // {id, data, resp, last}
  // md queue word: {trk, beat, last, data, poison}
  localparam MD_W = TRK_W + EHN_BEAT_IDX_W + 1 + EHN_BEAT_W + 1;
  localparam MDQ_DEPTH = 3;
  localparam MDQ_CNT_W = $clog2(MDQ_DEPTH + 1);

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Read accepted for this port: its ID's state
  input wire set_valid_i;
  input wire [TRK_W-1:0] set_trk_i;
  input wire set_ovl_i;  // the line is in the write-back buffer
  input wire [IDX_W-1:0] set_ovl_idx_i;  // its newest entry (pinned)
  input wire set_lost_i;  // the line's write is lost (lost-line record): every beat poisoned
  // Buffer entries whose write is lost: their data is delivered poisoned
  input wire [WBB_DEPTH-1:0] ent_lost_i;
  // Buffer RAM read for an overlaid beat (row in the cycle after a grant)
  output wire ovl_rd_req_o;
  output wire [IDX_W-1:0] ovl_rd_idx_o;
  input wire ovl_rd_gnt_i;
  input wire [ROW_W-1:0] ram_rd_data_i;
  // Pin release of an overlaid read's entry (its last beat)
  output wire pin_dec_valid_o;
  output wire [IDX_W-1:0] pin_dec_idx_o;
  // Read-side fault event, registered
  output wire flt_valid_o;
  output wire [MIF_FLT_R_KIND_W-1:0] flt_kind_o;
  output wire [MEM_ID_W-1:0] flt_id_o;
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
  output wire md_last_o;
  output wire [EHN_BEAT_W-1:0] md_data_o;
  output wire md_poison_o;

  // -------------------------------------------------------------------------
  // R input register
  // -------------------------------------------------------------------------
  wire                  rr_r_valid;
  wire                  rr_r_pop;
  wire [       R_W-1:0] rr_r_data;
  wire [  MEM_ID_W-1:0] rr_rid;
  wire [EHN_BEAT_W-1:0] rr_rdata;
  wire [AXI_RESP_W-1:0] rr_rresp;
  wire                  rr_rlast;

  ehn_skid #(
    .WIDTH(R_W)
  ) u_r_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (mem_rvalid_i),
    .in_ready_o (mem_rready_o),
    .in_data_i  ({mem_rid_i, mem_rdata_i, mem_rresp_i, mem_rlast_i}),
    .out_valid_o(rr_r_valid),
    .out_ready_i(rr_r_pop),
    .out_data_o (rr_r_data)
  );

  assign {rr_rid, rr_rdata, rr_rresp, rr_rlast} = rr_r_data;

  // -------------------------------------------------------------------------
  // Per-ID state
  // -------------------------------------------------------------------------
  reg  [      TRK_DEPTH-1:0] rr_out_q;  // a read of this ID is outstanding on this port
  reg  [      TRK_DEPTH-1:0] rr_out_d;
  reg  [      TRK_DEPTH-1:0] rr_beat_q;  // next beat of the ID is beat 1
  reg  [      TRK_DEPTH-1:0] rr_beat_d;
  reg  [      TRK_DEPTH-1:0] rr_ovl_q;  // the ID's read overlays a buffer entry
  reg  [      TRK_DEPTH-1:0] rr_ovl_d;
  reg  [      TRK_DEPTH-1:0] rr_lost_q;  // the ID's line is recorded lost: beats poisoned
  reg  [      TRK_DEPTH-1:0] rr_lost_d;
  wire [TRK_DEPTH*IDX_W-1:0] rr_ovl_tbl;
  wire [          TRK_W-1:0] rr_trk;
  wire                       rr_rid_high;  // RID bits above the tracker index set
  wire                       rr_id_out;
  wire                       rr_id_beat;
  wire                       rr_id_ovl;
  wire [          IDX_W-1:0] rr_id_ovl_idx;
  wire                       rr_stray;
  wire                       rr_room;
  wire                       rr_go;  // the beat moves to the merge stage
  wire                       rr_drop;  // the beat is dropped as stray
  wire [      MDQ_CNT_W-1:0] rr_mdq_count;
  reg                        rr_m_valid_q;

  assign rr_trk        = rr_rid[TRK_W-1:0];
  assign rr_rid_high   = |rr_rid[MEM_ID_W-1:TRK_W];
  assign rr_id_out     = rr_out_q[rr_trk];
  assign rr_id_beat    = rr_beat_q[rr_trk];
  assign rr_id_ovl     = rr_ovl_q[rr_trk];
  assign rr_id_ovl_idx = rr_ovl_tbl[rr_trk*IDX_W+:IDX_W];
  assign rr_stray      = rr_rid_high || !rr_id_out || (rr_rlast != rr_id_beat);

  // The md queue has room a cycle later for this beat and the one in the merge stage.
  assign rr_room       = ({1'b0, rr_mdq_count} + {{MDQ_CNT_W{1'b0}}, rr_m_valid_q}) < MDQ_DEPTH;
  assign ovl_rd_req_o  = rr_r_valid && !rr_stray && rr_id_ovl && rr_room;
  assign ovl_rd_idx_o  = rr_id_ovl_idx;
  assign rr_go         = rr_r_valid && !rr_stray && rr_room && (!rr_id_ovl || ovl_rd_gnt_i);
  assign rr_drop       = rr_r_valid && rr_stray;
  assign rr_r_pop      = rr_go || rr_drop;

  // A tracker entry has one read at a time: the set of a new read and the last beat of the
  // previous one never meet on one ID; the set is applied last regardless.
  always @* begin
    rr_out_d  = rr_out_q;
    rr_beat_d = rr_beat_q;
    rr_ovl_d  = rr_ovl_q;
    rr_lost_d = rr_lost_q;
    if (rr_go) begin
      rr_beat_d[rr_trk] = !rr_rlast;
      if (rr_rlast) begin
        rr_out_d[rr_trk]  = 1'b0;
        rr_ovl_d[rr_trk]  = 1'b0;
        rr_lost_d[rr_trk] = 1'b0;
      end
    end
    if (set_valid_i) begin
      rr_out_d[set_trk_i]  = 1'b1;
      rr_beat_d[set_trk_i] = 1'b0;
      rr_ovl_d[set_trk_i]  = set_ovl_i;
      rr_lost_d[set_trk_i] = set_lost_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_out_q  <= {TRK_DEPTH{1'b0}};
      rr_beat_q <= {TRK_DEPTH{1'b0}};
      rr_ovl_q  <= {TRK_DEPTH{1'b0}};
      rr_lost_q <= {TRK_DEPTH{1'b0}};
    end else begin
      rr_out_q  <= rr_out_d;
      rr_beat_q <= rr_beat_d;
      rr_ovl_q  <= rr_ovl_d;
      rr_lost_q <= rr_lost_d;
    end
  end

  genvar trk;
  generate
    for (trk = 0; trk < TRK_DEPTH; trk = trk + 1) begin : g_ovl
      reg [IDX_W-1:0] idx_q;

      always @(posedge clk) begin
        if (set_valid_i && set_ovl_i && (set_trk_i == trk)) begin
          idx_q <= set_ovl_idx_i;
        end
      end

      assign rr_ovl_tbl[trk*IDX_W+:IDX_W] = idx_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Merge stage
  // -------------------------------------------------------------------------
  reg     [        TRK_W-1:0] rr_m_trk_q;
  reg                         rr_m_beat_q;
  reg                         rr_m_last_q;
  reg     [   EHN_BEAT_W-1:0] rr_m_data_q;
  reg                         rr_m_err_q;
  reg                         rr_m_ovl_q;
  reg                         rr_m_lost_q;  // the overlay's entry is lost
  reg                         rr_m_rec_q;  // the line is recorded lost
  wire                        rr_pin_now;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       LINE_W-1:0] rr_row_line;  // the row's line is the read's line
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        rr_row_poison;
  wire    [EHN_LINE_BE_W-1:0] rr_row_be;
  wire    [   EHN_LINE_W-1:0] rr_row_data;
  wire    [   EHN_BEAT_W-1:0] rr_half_data;
  wire    [EHN_BEAT_BE_W-1:0] rr_half_be;
  reg     [   EHN_BEAT_W-1:0] rr_md_data;
  wire                        rr_md_poison;
  integer                     byte_m;

  // The pin release is registered (one cycle after the last beat leaves the ID stage), so the
  // RAM grant is not in front of the buffer's pin counters.
  reg                         rr_pin_dec_q;
  reg     [        IDX_W-1:0] rr_pin_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_m_valid_q <= 1'b0;
      rr_pin_dec_q <= 1'b0;
    end else begin
      rr_m_valid_q <= rr_go;
      rr_pin_dec_q <= rr_pin_now;
    end
  end

  assign rr_pin_now = rr_go && rr_rlast && rr_id_ovl;

  always @(posedge clk) begin
    if (rr_pin_now) begin
      rr_pin_idx_q <= ovl_rd_idx_o;
    end
  end

  assign pin_dec_valid_o = rr_pin_dec_q;
  assign pin_dec_idx_o   = rr_pin_idx_q;

  always @(posedge clk) begin
    if (rr_go) begin
      rr_m_trk_q  <= rr_trk;
      rr_m_beat_q <= rr_id_beat;
      rr_m_last_q <= rr_rlast;
      rr_m_data_q <= rr_rdata;
      rr_m_err_q  <= rr_rresp[1];
      rr_m_ovl_q  <= rr_id_ovl;
      rr_m_lost_q <= ent_lost_i[rr_id_ovl_idx];
      rr_m_rec_q  <= rr_lost_q[rr_trk];
    end
  end

  assign {rr_row_line, rr_row_poison, rr_row_be, rr_row_data} = ram_rd_data_i;
  assign rr_half_data = rr_m_beat_q ? rr_row_data[EHN_LINE_W-1:EHN_BEAT_W] :
      rr_row_data[EHN_BEAT_W-1:0];
  assign rr_half_be = rr_m_beat_q ? rr_row_be[EHN_LINE_BE_W-1:EHN_BEAT_BE_W] :
      rr_row_be[EHN_BEAT_BE_W-1:0];

  // Overlay: bytes written by buffered writes replace the memory bytes. The memory bytes the
  // writes do not cover are the same before and after them.
  always @* begin
    rr_md_data = rr_m_data_q;
    for (byte_m = 0; byte_m < EHN_BEAT_BE_W; byte_m = byte_m + 1) begin
      if (rr_m_ovl_q && rr_half_be[byte_m]) begin
        rr_md_data[byte_m*8+:8] = rr_half_data[byte_m*8+:8];
      end
    end
  end

  // Per beat: a memory error poisons only a beat that uses a memory byte (its half of the
  // row's byte enables not all set).
  assign rr_md_poison = (rr_m_err_q && !(rr_m_ovl_q && (&rr_half_be))) ||
      (rr_m_ovl_q && (rr_row_poison || rr_m_lost_q)) || rr_m_rec_q;

  wire [MD_W-1:0] rr_mdq_out;

  // The ID stage's room check guarantees the queue is not full when the merge stage writes.
  ehn_fifo #(
    .WIDTH(MD_W),
    .DEPTH(MDQ_DEPTH)
  ) u_mdq (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid_i(rr_m_valid_q),
    /* verilator lint_off PINCONNECTEMPTY */
    .in_ready_o(),  // room reserved
    /* verilator lint_on PINCONNECTEMPTY */
    .in_data_i({rr_m_trk_q, rr_m_beat_q, rr_m_last_q, rr_md_data, rr_md_poison}),
    .out_valid_o(md_valid_o),
    .out_ready_i(md_ready_i),
    .out_data_o(rr_mdq_out),
    .count_o(rr_mdq_count)
  );

  assign {md_trk_o, md_beat_o, md_last_o, md_data_o, md_poison_o} = rr_mdq_out;

  // -------------------------------------------------------------------------
  // Fault event register
  // -------------------------------------------------------------------------
  reg                         rr_flt_valid_q;
  reg  [MIF_FLT_R_KIND_W-1:0] rr_flt_kind_q;
  reg  [        MEM_ID_W-1:0] rr_flt_id_q;
  wire                        rr_flt_now;

  assign rr_flt_now = rr_drop || (rr_go && rr_rresp[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_flt_valid_q <= 1'b0;
    end else begin
      rr_flt_valid_q <= rr_flt_now;
    end
  end

  always @(posedge clk) begin
    if (rr_flt_now) begin
      rr_flt_kind_q <= rr_drop ? MIF_FLT_R_STRAY : MIF_FLT_R_RESP;
      rr_flt_id_q   <= rr_rid;
    end
  end

  assign flt_valid_o = rr_flt_valid_q;
  assign flt_kind_o  = rr_flt_kind_q;
  assign flt_id_o    = rr_flt_id_q;

  // Unused: RRESP[0] (OKAY and EXOKAY are both success; SLVERR and DECERR both errors).
  wire rr_unused;
  assign rr_unused = rr_rresp[0];

endmodule
