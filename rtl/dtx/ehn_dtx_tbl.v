// ehn_dtx_tbl: routing table of direct transfer, one entry per tracker entry.
// An entry holds two records written by the same protocol-engine action: the memory record
// (empty/undecided, ROUTE or DROP) for the entry's memory read, and the forward record
// (pending, with route and write-back-if-dirty flags) for a forward's answer. The destination
// fields (INFO_W bits) are shared by both records; the line address is kept for write-backs.
// N_MEM memory and N_CCP forward clear ports empty a record once its data has been consumed;
// N_MEM memory and N_CCP forward lookup ports and one line port read an entry by index.
// Latency: reads are combinational (a TRK_DEPTH:1 select per port); a write or a clear is
// visible to reads from the next cycle (no bypass).
// Handshakes: none. A write and a clear of the same record in one cycle leave it written.

module ehn_dtx_tbl (
  clk,
  rst_n,
  wr_valid_i,
  wr_trk_i,
  wr_mem_i,
  wr_mem_route_i,
  wr_fwd_i,
  wr_fwd_route_i,
  wr_fwd_wb_i,
  wr_info_i,
  wr_line_i,
  mclr_valid_i,
  mclr_trk_i,
  fclr_valid_i,
  fclr_trk_i,
  mrd_trk_i,
  mrd_decided_o,
  mrd_route_o,
  mrd_info_o,
  frd_trk_i,
  frd_pending_o,
  frd_route_o,
  frd_wb_o,
  frd_info_o,
  lrd_trk_i,
  lrd_line_o
);

  parameter TRK_DEPTH = 128;  // entries, power of 2, 8 to 128
  parameter N_MEM = 2;  // memory clear and lookup ports, 1 to 4
  parameter N_FWD = 8;  // forward clear and lookup ports (one per coherent port), 1 to 16
  parameter INFO_W = 18;  // destination fields of a routed record
  parameter LINE_W = 34;  // line address

  localparam TRK_W = $clog2(TRK_DEPTH);

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Write from the action: either record or both, shared destination fields
  input wire wr_valid_i;
  input wire [TRK_W-1:0] wr_trk_i;
  input wire wr_mem_i;  // write the memory record
  input wire wr_mem_route_i;  // memory data goes to the requester (else DROP)
  input wire wr_fwd_i;  // write the forward record
  input wire wr_fwd_route_i;  // forwarded data goes to the requester
  input wire wr_fwd_wb_i;  // dirty forwarded data is written to memory
  input wire [INFO_W-1:0] wr_info_i;
  input wire [LINE_W-1:0] wr_line_i;
  // Clears (registered done events)
  input wire [N_MEM-1:0] mclr_valid_i;
  input wire [N_MEM*TRK_W-1:0] mclr_trk_i;
  input wire [N_FWD-1:0] fclr_valid_i;
  input wire [N_FWD*TRK_W-1:0] fclr_trk_i;
  // Memory-record lookup per memory stream
  input wire [N_MEM*TRK_W-1:0] mrd_trk_i;
  output wire [N_MEM-1:0] mrd_decided_o;
  output wire [N_MEM-1:0] mrd_route_o;
  output wire [N_MEM*INFO_W-1:0] mrd_info_o;
  // Forward-record lookup per forwarded-data stream
  input wire [N_FWD*TRK_W-1:0] frd_trk_i;
  output wire [N_FWD-1:0] frd_pending_o;
  output wire [N_FWD-1:0] frd_route_o;
  output wire [N_FWD-1:0] frd_wb_o;
  output wire [N_FWD*INFO_W-1:0] frd_info_o;
  // Line lookup for the memory write-back
  input wire [TRK_W-1:0] lrd_trk_i;
  output wire [LINE_W-1:0] lrd_line_o;

  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_tbl: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (N_MEM < 1 || N_MEM > 4) begin : g_bad_n_mem
      $error("ehn_dtx_tbl: N_MEM must be 1 to 4");
    end
    if (N_FWD < 1 || N_FWD > 16) begin : g_bad_n_fwd
      $error("ehn_dtx_tbl: N_FWD must be 1 to 16");
    end
  endgenerate

  wire [       TRK_DEPTH-1:0] tbl_m_dec;
  wire [       TRK_DEPTH-1:0] tbl_m_route;
  wire [       TRK_DEPTH-1:0] tbl_f_pend;
  wire [       TRK_DEPTH-1:0] tbl_f_route;
  wire [       TRK_DEPTH-1:0] tbl_f_wb;
  wire [TRK_DEPTH*INFO_W-1:0] tbl_info;
  wire [TRK_DEPTH*LINE_W-1:0] tbl_line;

  genvar ent;
  genvar prt;
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
      localparam [TRK_W-1:0] ENT_IDX = ent;
      wire              ent_wr;
      wire [ N_MEM-1:0] ent_mclr_by;
      wire [ N_FWD-1:0] ent_fclr_by;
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
      reg  [INFO_W-1:0] ent_info_q;
      reg  [LINE_W-1:0] ent_line_q;

      assign ent_wr = wr_valid_i & (wr_trk_i == ENT_IDX);
      for (prt = 0; prt < N_MEM; prt = prt + 1) begin : g_mclr
        assign ent_mclr_by[prt] = mclr_valid_i[prt] & (mclr_trk_i[prt*TRK_W+:TRK_W] == ENT_IDX);
      end
      for (prt = 0; prt < N_FWD; prt = prt + 1) begin : g_fclr
        assign ent_fclr_by[prt] = fclr_valid_i[prt] & (fclr_trk_i[prt*TRK_W+:TRK_W] == ENT_IDX);
      end
      assign ent_mclr = |ent_mclr_by;
      assign ent_fclr = |ent_fclr_by;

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

      always @* begin
        ent_f_pend_d  = ent_f_pend_q;
        ent_f_route_d = ent_f_route_q;
        ent_f_wb_d    = ent_f_wb_q;
        if (ent_wr & wr_fwd_i) begin
          ent_f_pend_d  = 1'b1;
          ent_f_route_d = wr_fwd_route_i;
          ent_f_wb_d    = wr_fwd_wb_i;
        end else if (ent_fclr) begin
          ent_f_pend_d  = 1'b0;
          ent_f_route_d = 1'b0;
          ent_f_wb_d    = 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_m_dec_q   <= 1'b0;
          ent_m_route_q <= 1'b0;
          ent_f_pend_q  <= 1'b0;
          ent_f_route_q <= 1'b0;
          ent_f_wb_q    <= 1'b0;
        end else begin
          ent_m_dec_q   <= ent_m_dec_d;
          ent_m_route_q <= ent_m_route_d;
          ent_f_pend_q  <= ent_f_pend_d;
          ent_f_route_q <= ent_f_route_d;
          ent_f_wb_q    <= ent_f_wb_d;
        end
      end

      // Shared destination fields: written by every action that writes a record. An entry
      // has one action per allocation, so the two records never need different fields.
      always @(posedge clk) begin
        if (ent_wr & (wr_mem_i | wr_fwd_i)) begin
          ent_info_q <= wr_info_i;
        end
      end

      // The line is needed only by a forward that may write memory.
      always @(posedge clk) begin
        if (ent_wr & wr_fwd_i & wr_fwd_wb_i) begin
          ent_line_q <= wr_line_i;
        end
      end

      assign tbl_m_dec[ent]               = ent_m_dec_q;
      assign tbl_m_route[ent]             = ent_m_route_q;
      assign tbl_f_pend[ent]              = ent_f_pend_q;
      assign tbl_f_route[ent]             = ent_f_route_q;
      assign tbl_f_wb[ent]                = ent_f_wb_q;
      assign tbl_info[ent*INFO_W+:INFO_W] = ent_info_q;
      assign tbl_line[ent*LINE_W+:LINE_W] = ent_line_q;
    end

    // Lookup ports: a TRK_DEPTH:1 select each, clog2(TRK_DEPTH) mux levels.
    for (prt = 0; prt < N_MEM; prt = prt + 1) begin : g_mrd
      wire [TRK_W-1:0] idx = mrd_trk_i[prt*TRK_W+:TRK_W];
      assign mrd_decided_o[prt]             = tbl_m_dec[idx];
      assign mrd_route_o[prt]               = tbl_m_route[idx];
      assign mrd_info_o[prt*INFO_W+:INFO_W] = tbl_info[idx*INFO_W+:INFO_W];
    end
    for (prt = 0; prt < N_FWD; prt = prt + 1) begin : g_frd
      wire [TRK_W-1:0] idx = frd_trk_i[prt*TRK_W+:TRK_W];
      assign frd_pending_o[prt]             = tbl_f_pend[idx];
      assign frd_route_o[prt]               = tbl_f_route[idx];
      assign frd_wb_o[prt]                  = tbl_f_wb[idx];
      assign frd_info_o[prt*INFO_W+:INFO_W] = tbl_info[idx*INFO_W+:INFO_W];
    end
  endgenerate

  assign lrd_line_o = tbl_line[lrd_trk_i*LINE_W+:LINE_W];

endmodule
