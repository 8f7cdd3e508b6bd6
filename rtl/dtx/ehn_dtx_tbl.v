// ehn_dtx_tbl: routing table of direct transfer, one entry per tracker entry.
// An entry holds the memory record (undecided, ROUTE or DROP) for the entry's memory read,
// the forward record (pending, with route, write-back-if-dirty and recall flags) for a
// forward's answer, and the destination fields (INFO_W bits) that an action writes. The
// forwarded line's address sits in two 1R1W RAMs: one written by actions, one by recalls.
// Writes: one action and one recall per cycle (different entries). Clears: N_MEM memory and
// one forward clear port (registered done events) empty a record.
// Lookups: N_MEM memory ports and one forward port, each a TRK_DEPTH:1 one-hot AND-OR select
// of flops decoded from the caller's (registered) index; a line read by the forward port's
// index returns both RAM words in the next cycle.
// Latency: lookups combinational; a write or a clear is visible from the next cycle.
// Handshakes: none. A write and a clear of the same record in one cycle leave it written.

module ehn_dtx_tbl #(
  parameter TRK_DEPTH = 128,  // entries, power of 2, 8 to 128
  parameter N_MEM     = 2,    // memory clear and lookup ports, 1 to 4
  parameter INFO_W    = 18,   // destination fields of a routed record
  parameter LINE_W    = 34    // line address
) (
  input  wire                               clk,
  input  wire                               rst_n,
  // Write from the action: either record or both, shared destination fields
  input  wire                               wr_valid_i,
  input  wire [      $clog2(TRK_DEPTH)-1:0] wr_trk_i,
  input  wire                               wr_mem_i,        // write the memory record
  input  wire                               wr_mem_route_i,  // memory data goes to the requester
  input  wire                               wr_fwd_i,        // write the forward record
  input  wire                               wr_fwd_route_i,  // forwarded data to the requester
  input  wire                               wr_fwd_wb_i,     // dirty forwarded data to memory
  input  wire [                 INFO_W-1:0] wr_info_i,
  input  wire [                 LINE_W-1:0] wr_line_i,
  // Write from a back-invalidation recall: forward record only, written back if dirty
  input  wire                               vic_valid_i,
  input  wire [      $clog2(TRK_DEPTH)-1:0] vic_trk_i,
  input  wire [                 LINE_W-1:0] vic_line_i,
  // Clears (registered done events)
  input  wire [                  N_MEM-1:0] mclr_valid_i,
  input  wire [N_MEM*$clog2(TRK_DEPTH)-1:0] mclr_trk_i,
  input  wire                               fclr_valid_i,
  input  wire [      $clog2(TRK_DEPTH)-1:0] fclr_trk_i,
  // Memory-record lookup per memory stream
  input  wire [N_MEM*$clog2(TRK_DEPTH)-1:0] mrd_trk_i,
  output reg  [                  N_MEM-1:0] mrd_decided_o,
  output reg  [                  N_MEM-1:0] mrd_route_o,
  output reg  [           N_MEM*INFO_W-1:0] mrd_info_o,
  // Forward-record lookup for the forwarded-data lane
  input  wire [      $clog2(TRK_DEPTH)-1:0] frd_trk_i,
  output reg                                frd_pending_o,
  output reg                                frd_route_o,
  output reg                                frd_wb_o,
  output reg                                frd_vic_o,
  output reg  [                 INFO_W-1:0] frd_info_o,
  // Line read at frd_trk_i; both words in the next cycle
  input  wire                               lrd_en_i,
  output wire [                 LINE_W-1:0] lrd_act_line_o,
  output wire [                 LINE_W-1:0] lrd_vic_line_o
);

  localparam TRK_W = $clog2(TRK_DEPTH);

  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_tbl: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (N_MEM < 1 || N_MEM > 4) begin : g_bad_n_mem
      $error("ehn_dtx_tbl: N_MEM must be 1 to 4");
    end
  endgenerate

  wire [       TRK_DEPTH-1:0] tbl_m_dec;
  wire [       TRK_DEPTH-1:0] tbl_m_route;
  wire [       TRK_DEPTH-1:0] tbl_f_pend;
  wire [       TRK_DEPTH-1:0] tbl_f_route;
  wire [       TRK_DEPTH-1:0] tbl_f_wb;
  wire [       TRK_DEPTH-1:0] tbl_f_vic;
  wire [TRK_DEPTH*INFO_W-1:0] tbl_info;

  genvar ent;
  genvar prt;
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
      localparam [TRK_W-1:0] ENT_IDX = ent;
      wire              ent_wr;
      wire              ent_vwr;
      wire [ N_MEM-1:0] ent_mclr_by;
      wire              ent_mclr;
      wire              ent_fclr;
      reg               ent_m_dec_q;
      reg               ent_m_dec_d;
      reg               ent_m_route_q;
      reg               ent_m_route_d;
      reg               ent_f_pend_q;
      reg               ent_f_pend_d;
      reg               ent_f_route_q;
      reg               ent_f_route_d;
      reg               ent_f_wb_q;
      reg               ent_f_wb_d;
      reg               ent_f_vic_q;
      reg               ent_f_vic_d;
      reg  [INFO_W-1:0] ent_info_q;

      assign ent_wr  = wr_valid_i & (wr_trk_i == ENT_IDX);
      assign ent_vwr = vic_valid_i & (vic_trk_i == ENT_IDX);
      for (prt = 0; prt < N_MEM; prt = prt + 1) begin : g_mclr
        assign ent_mclr_by[prt] = mclr_valid_i[prt] & (mclr_trk_i[prt*TRK_W+:TRK_W] == ENT_IDX);
      end
      assign ent_mclr = |ent_mclr_by;
      assign ent_fclr = fclr_valid_i & (fclr_trk_i == ENT_IDX);

      always @* begin
        ent_m_dec_d   = ent_m_dec_q;
        ent_m_route_d = ent_m_route_q;
        if (ent_wr & wr_mem_i) begin
          ent_m_dec_d   = 1'b1;
          ent_m_route_d = wr_mem_route_i;
        end else if (ent_mclr) begin
          ent_m_dec_d   = 1'b0;
          ent_m_route_d = 1'b0;
        end
      end

      // A recall and an action never name the same entry in one cycle; the recall wins.
      always @* begin
        ent_f_pend_d  = ent_f_pend_q;
        ent_f_route_d = ent_f_route_q;
        ent_f_wb_d    = ent_f_wb_q;
        ent_f_vic_d   = ent_f_vic_q;
        if (ent_vwr) begin
          ent_f_pend_d  = 1'b1;
          ent_f_route_d = 1'b0;
          ent_f_wb_d    = 1'b1;
          ent_f_vic_d   = 1'b1;
        end else if (ent_wr & wr_fwd_i) begin
          ent_f_pend_d  = 1'b1;
          ent_f_route_d = wr_fwd_route_i;
          ent_f_wb_d    = wr_fwd_wb_i;
          ent_f_vic_d   = 1'b0;
        end else if (ent_fclr) begin
          ent_f_pend_d  = 1'b0;
          ent_f_route_d = 1'b0;
          ent_f_wb_d    = 1'b0;
          ent_f_vic_d   = 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_m_dec_q   <= 1'b0;
          ent_m_route_q <= 1'b0;
          ent_f_pend_q  <= 1'b0;
          ent_f_route_q <= 1'b0;
          ent_f_wb_q    <= 1'b0;
          ent_f_vic_q   <= 1'b0;
        end else begin
          ent_m_dec_q   <= ent_m_dec_d;
          ent_m_route_q <= ent_m_route_d;
          ent_f_pend_q  <= ent_f_pend_d;
          ent_f_route_q <= ent_f_route_d;
          ent_f_wb_q    <= ent_f_wb_d;
          ent_f_vic_q   <= ent_f_vic_d;
        end
      end

      // Destination fields: written by every action that writes a record. An entry has one
      // action per allocation, so the two records never need different fields.
      always @(posedge clk) begin
        if (ent_wr & (wr_mem_i | wr_fwd_i)) begin
          ent_info_q <= wr_info_i;
        end
      end

      assign tbl_m_dec[ent]               = ent_m_dec_q;
      assign tbl_m_route[ent]             = ent_m_route_q;
      assign tbl_f_pend[ent]              = ent_f_pend_q;
      assign tbl_f_route[ent]             = ent_f_route_q;
      assign tbl_f_wb[ent]                = ent_f_wb_q;
      assign tbl_f_vic[ent]               = ent_f_vic_q;
      assign tbl_info[ent*INFO_W+:INFO_W] = ent_info_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Lookups: one-hot AND-OR selects, the one-hot an equality decode of the index
  // -------------------------------------------------------------------------
  integer lk;
  integer sel;

  always @* begin
    mrd_decided_o = {N_MEM{1'b0}};
    mrd_route_o   = {N_MEM{1'b0}};
    mrd_info_o    = {(N_MEM * INFO_W) {1'b0}};
    for (lk = 0; lk < N_MEM; lk = lk + 1) begin
      for (sel = 0; sel < TRK_DEPTH; sel = sel + 1) begin
        if (mrd_trk_i[lk*TRK_W+:TRK_W] == sel[TRK_W-1:0]) begin
          mrd_decided_o[lk] = mrd_decided_o[lk] | tbl_m_dec[sel];
          mrd_route_o[lk] = mrd_route_o[lk] | tbl_m_route[sel];
          mrd_info_o[lk*INFO_W+:INFO_W] = mrd_info_o[lk*INFO_W+:INFO_W] |
                                          tbl_info[sel*INFO_W+:INFO_W];
        end
      end
    end
  end

  always @* begin
    frd_pending_o = 1'b0;
    frd_route_o   = 1'b0;
    frd_wb_o      = 1'b0;
    frd_vic_o     = 1'b0;
    frd_info_o    = {INFO_W{1'b0}};
    for (sel = 0; sel < TRK_DEPTH; sel = sel + 1) begin
      if (frd_trk_i == sel[TRK_W-1:0]) begin
        frd_pending_o = frd_pending_o | tbl_f_pend[sel];
        frd_route_o   = frd_route_o | tbl_f_route[sel];
        frd_wb_o      = frd_wb_o | tbl_f_wb[sel];
        frd_vic_o     = frd_vic_o | tbl_f_vic[sel];
        frd_info_o    = frd_info_o | tbl_info[sel*INFO_W+:INFO_W];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Line address RAMs. The lane reads an entry only while its forward record is pending, and
  // the record's writer wrote the line at least one cycle before: never the same address in
  // one cycle.
  // -------------------------------------------------------------------------
  ehn_ram_2p #(
    .DEPTH(TRK_DEPTH),
    .WIDTH(LINE_W)
  ) u_act_line (
    .clk      (clk),
    .rd_en_i  (lrd_en_i),
    .rd_addr_i(frd_trk_i),
    .rd_data_o(lrd_act_line_o),
    .wr_en_i  (wr_valid_i & wr_fwd_i),
    .wr_addr_i(wr_trk_i),
    .wr_data_i(wr_line_i)
  );

  ehn_ram_2p #(
    .DEPTH(TRK_DEPTH),
    .WIDTH(LINE_W)
  ) u_vic_line (
    .clk      (clk),
    .rd_en_i  (lrd_en_i),
    .rd_addr_i(frd_trk_i),
    .rd_data_o(lrd_vic_line_o),
    .wr_en_i  (vic_valid_i),
    .wr_addr_i(vic_trk_i),
    .wr_data_i(vic_line_i)
  );

endmodule
