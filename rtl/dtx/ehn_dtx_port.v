// ehn_dtx_port: arbiter and registered output stage of one home-to-client DAT link.
// N_SRC streams (the memory streams, then the forwarded-data streams) offer beats for this
// port (req_i, with last_i on a line's last beat); a round-robin arbiter (ehn_rr_arb, two
// parallel-prefix selects: about clog2(N_SRC)+3 levels) picks one, and the link locks to that
// stream from a line's first beat to its last, so the beats of one line are contiguous on the
// link. The arbiter's priority moves on only after a last beat (fairness per line).
// Latency: a beat taken in cycle c (take_o high) is on the link (out_valid_o) in cycle c+1.
// Handshakes: out_valid_o/out_ready_i valid/ready; full throughput (a beat is taken while the
// register empties). take_o is combinational from req_i, the lock and out_ready_i.

module ehn_dtx_port #(
  parameter N_SRC = 10,  // offering streams, 1 to 20
  parameter DAT_W = 282  // beat payload width
) (
  input  wire                   clk,
  input  wire                   rst_n,
  // Beats offered by the streams
  input  wire [      N_SRC-1:0] req_i,
  input  wire [      N_SRC-1:0] last_i,
  input  wire [N_SRC*DAT_W-1:0] dat_i,
  output wire [      N_SRC-1:0] take_o,
  // DAT link, home to client (registered)
  output wire                   out_valid_o,
  input  wire                   out_ready_i,
  output wire [      DAT_W-1:0] out_dat_o
);

  localparam IDX_W = (N_SRC > 1) ? $clog2(N_SRC) : 1;

  generate
    if (N_SRC < 1 || N_SRC > 20) begin : g_bad_n_src
      $error("ehn_dtx_port: N_SRC must be 1 to 20");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Arbitration with a per-line lock
  // -------------------------------------------------------------------------
  // The lock is kept as a registered requester mask: all ones between lines, the locked
  // stream's one-hot grant while a line is half sent, so the requests see one AND level.
  reg  [N_SRC-1:0] prt_allow_q;
  reg  [N_SRC-1:0] prt_allow_d;
  wire [N_SRC-1:0] prt_req;
  wire [N_SRC-1:0] prt_gnt;
  wire             prt_free;
  wire             prt_load;
  wire             prt_last;
  reg              prt_out_valid_q;
  reg              prt_out_valid_d;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] prt_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */

  // While a line is half sent only its stream may continue.
  assign prt_req  = req_i & prt_allow_q;
  assign prt_free = ~prt_out_valid_q | out_ready_i;
  assign prt_load = prt_free & |prt_gnt;
  assign prt_last = |(prt_gnt & last_i);
  assign take_o   = prt_gnt & {N_SRC{prt_free}};

  ehn_rr_arb #(
    .N(N_SRC)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (prt_req),
    .take_i   (prt_load & prt_last),
    .gnt_o    (prt_gnt),
    .gnt_idx_o(prt_gnt_idx)
  );

  always @* begin
    prt_allow_d = prt_allow_q;
    if (prt_load) begin
      prt_allow_d = prt_last ? {N_SRC{1'b1}} : prt_gnt;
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
    for (sel = 0; sel < N_SRC; sel = sel + 1) begin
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
      prt_allow_q     <= {N_SRC{1'b1}};
      prt_out_valid_q <= 1'b0;
    end else begin
      prt_allow_q     <= prt_allow_d;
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
