// ehn_dtx_tbl: routing table of direct transfer, one entry per tracker entry.
// An entry is empty (undecided), ROUTE (with INFO_W bits of destination fields) or DROP.
// The write port comes from the protocol-engine action; N_MEM clear ports empty the entries
// whose memory read has consumed its last beat; N_MEM read ports look an entry up by index.
// Latency: reads are combinational (an AND-OR/mux tree over TRK_DEPTH entries); a write or a
// clear is visible to reads from the next cycle (no bypass: a beat that meets an entry in the
// cycle of its write waits one more cycle).
// Handshakes: none. A write and a clear of the same entry in one cycle leave it written.

module ehn_dtx_tbl (
  clk,
  rst_n,
  wr_valid_i,
  wr_trk_i,
  wr_route_i,
  wr_info_i,
  clr_valid_i,
  clr_trk_i,
  rd_trk_i,
  rd_decided_o,
  rd_route_o,
  rd_info_o
);

  parameter TRK_DEPTH = 128;  // entries, power of 2, 8 to 128
  parameter N_MEM = 2;  // read and clear ports, 1 to 4
  parameter INFO_W = 18;  // destination fields of a ROUTE entry

  localparam TRK_W = $clog2(TRK_DEPTH);

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Write from the action: entry decided as ROUTE (wr_route_i) or DROP
  input wire wr_valid_i;
  input wire [TRK_W-1:0] wr_trk_i;
  input wire wr_route_i;
  input wire [INFO_W-1:0] wr_info_i;
  // Clear per memory stream: the read's last beat was consumed
  input wire [N_MEM-1:0] clr_valid_i;
  input wire [N_MEM*TRK_W-1:0] clr_trk_i;
  // Lookup per memory stream
  input wire [N_MEM*TRK_W-1:0] rd_trk_i;
  output wire [N_MEM-1:0] rd_decided_o;
  output wire [N_MEM-1:0] rd_route_o;
  output wire [N_MEM*INFO_W-1:0] rd_info_o;

  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_tbl: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (N_MEM < 1 || N_MEM > 4) begin : g_bad_n_mem
      $error("ehn_dtx_tbl: N_MEM must be 1 to 4");
    end
  endgenerate

  wire [       TRK_DEPTH-1:0] tbl_decided;
  wire [       TRK_DEPTH-1:0] tbl_route;
  wire [TRK_DEPTH*INFO_W-1:0] tbl_info;

  genvar ent;
  genvar strm;
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
      localparam [TRK_W-1:0] ENT_IDX = ent;
      wire              ent_wr;
      wire [ N_MEM-1:0] ent_clr_by;
      wire              ent_clr;
      reg               ent_decided_q;
      reg               ent_decided_d;
      reg               ent_route_q;
      reg               ent_route_d;
      reg  [INFO_W-1:0] ent_info_q;

      assign ent_wr = wr_valid_i & (wr_trk_i == ENT_IDX);
      for (strm = 0; strm < N_MEM; strm = strm + 1) begin : g_clr
        assign ent_clr_by[strm] = clr_valid_i[strm] & (clr_trk_i[strm*TRK_W+:TRK_W] == ENT_IDX);
      end
      assign ent_clr = |ent_clr_by;

      always @* begin
        ent_decided_d = ent_decided_q;
        ent_route_d   = ent_route_q;
        if (ent_wr) begin
          ent_decided_d = 1'b1;
          ent_route_d   = wr_route_i;
        end else if (ent_clr) begin
          ent_decided_d = 1'b0;
          ent_route_d   = 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_decided_q <= 1'b0;
          ent_route_q   <= 1'b0;
        end else begin
          ent_decided_q <= ent_decided_d;
          ent_route_q   <= ent_route_d;
        end
      end

      always @(posedge clk) begin
        if (ent_wr) begin
          ent_info_q <= wr_info_i;
        end
      end

      assign tbl_decided[ent]             = ent_decided_q;
      assign tbl_route[ent]               = ent_route_q;
      assign tbl_info[ent*INFO_W+:INFO_W] = ent_info_q;
    end

    // One read port per memory stream: a TRK_DEPTH:1 select, clog2(TRK_DEPTH) mux levels.
    for (strm = 0; strm < N_MEM; strm = strm + 1) begin : g_rd
      wire [TRK_W-1:0] rd_idx = rd_trk_i[strm*TRK_W+:TRK_W];
      assign rd_decided_o[strm]             = tbl_decided[rd_idx];
      assign rd_route_o[strm]               = tbl_route[rd_idx];
      assign rd_info_o[strm*INFO_W+:INFO_W] = tbl_info[rd_idx*INFO_W+:INFO_W];
    end
  endgenerate

endmodule
