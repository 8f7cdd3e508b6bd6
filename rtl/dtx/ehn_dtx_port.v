// ehn_dtx_port: arbiter and registered output stage of one home-to-client DAT link.
// N_MEM streams offer beats for this port (req_i, with last_i on a line's last beat); a
// round-robin arbiter (ehn_rr_arb) picks one, and the link locks to that stream from a line's
// first beat to its last, so the beats of one line are contiguous on the link. The arbiter's
// priority moves on only after a last beat (fairness per line).
// Latency: a beat taken in cycle c (take_o high) is on the link (out_valid_o) in cycle c+1.
// Handshakes: out_valid_o/out_ready_i valid/ready; full throughput (a beat is taken while the
// register empties). take_o is combinational from req_i, the lock and out_ready_i.

module ehn_dtx_port #(
  parameter N_MEM = 2,   // offering streams, 1 to 4
  parameter DAT_W = 282  // beat payload width
) (
  input  wire                   clk,
  input  wire                   rst_n,
  // Beats offered by the streams
  input  wire [      N_MEM-1:0] req_i,
  input  wire [      N_MEM-1:0] last_i,
  input  wire [N_MEM*DAT_W-1:0] dat_i,
  output wire [      N_MEM-1:0] take_o,
  // DAT link, home to client (registered)
  output wire                   out_valid_o,
  input  wire                   out_ready_i,
  output wire [      DAT_W-1:0] out_dat_o
);

  localparam IDX_W = (N_MEM > 1) ? $clog2(N_MEM) : 1;

  generate
    if (N_MEM < 1 || N_MEM > 4) begin : g_bad_n_mem
      $error("ehn_dtx_port: N_MEM must be 1 to 4");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Arbitration with a per-line lock
  // -------------------------------------------------------------------------
  reg              prt_lock_q;
  reg              prt_lock_d;
  reg  [IDX_W-1:0] prt_lock_idx_q;
  reg  [IDX_W-1:0] prt_lock_idx_d;
  wire [N_MEM-1:0] prt_lock_oh;
  wire [N_MEM-1:0] prt_req;
  wire [N_MEM-1:0] prt_gnt;
  wire [IDX_W-1:0] prt_gnt_idx;
  wire             prt_free;
  wire             prt_load;
  wire             prt_last;
  reg              prt_out_valid_q;
  reg              prt_out_valid_d;

  genvar strm;
  generate
    for (strm = 0; strm < N_MEM; strm = strm + 1) begin : g_lock
      localparam [IDX_W-1:0] STRM_IDX = strm;
      assign prt_lock_oh[strm] = (prt_lock_idx_q == STRM_IDX);
    end
  endgenerate

  // While a line is half sent only its stream may continue.
  assign prt_req  = prt_lock_q ? (req_i & prt_lock_oh) : req_i;
  assign prt_free = ~prt_out_valid_q | out_ready_i;
  assign prt_load = prt_free & |prt_gnt;
  assign prt_last = |(prt_gnt & last_i);
  assign take_o   = prt_gnt & {N_MEM{prt_free}};

  ehn_rr_arb #(
    .N(N_MEM)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (prt_req),
    .take_i   (prt_load & prt_last),
    .gnt_o    (prt_gnt),
    .gnt_idx_o(prt_gnt_idx)
  );

  always @* begin
    prt_lock_d     = prt_lock_q;
    prt_lock_idx_d = prt_lock_idx_q;
    if (prt_load) begin
      prt_lock_d     = ~prt_last;
      prt_lock_idx_d = prt_gnt_idx;
    end
  end

  // -------------------------------------------------------------------------
  // Output register
  // -------------------------------------------------------------------------
  reg     [DAT_W-1:0] prt_out_dat_q;
  reg     [DAT_W-1:0] prt_sel_dat;
  integer             sel;

  // One-hot AND-OR select of the granted stream's beat.
  always @* begin
    prt_sel_dat = {DAT_W{1'b0}};
    for (sel = 0; sel < N_MEM; sel = sel + 1) begin
      prt_sel_dat = prt_sel_dat | ({DAT_W{prt_gnt[sel]}} & dat_i[sel*DAT_W+:DAT_W]);
    end
  end

  always @* begin
    prt_out_valid_d = prt_out_valid_q;
    if (prt_load) begin
      prt_out_valid_d = 1'b1;
    end else if (out_ready_i) begin
      prt_out_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prt_lock_q      <= 1'b0;
      prt_lock_idx_q  <= {IDX_W{1'b0}};
      prt_out_valid_q <= 1'b0;
    end else begin
      prt_lock_q      <= prt_lock_d;
      prt_lock_idx_q  <= prt_lock_idx_d;
      prt_out_valid_q <= prt_out_valid_d;
    end
  end

  always @(posedge clk) begin
    if (prt_load) begin
      prt_out_dat_q <= prt_sel_dat;
    end
  end

  assign out_valid_o = prt_out_valid_q;
  assign out_dat_o   = prt_out_dat_q;

endmodule
