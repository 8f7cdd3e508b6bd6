// ehn_snp_col_chk: invariants of the snoop collection state (ehn_snp_col), bound to every
// instance (ehn_snp_bind.sv).
// Checked: an action loads only an entry whose collection is finished (an entry reused while
// answers are outstanding would mix two transactions' answers) and loads at least one
// expected answer; an inactive entry holds no expected answer and no relay; relay bits exist
// only on relaying entries; no port has both an Inv-Ack expected and one waiting for relay;
// done pulses last one cycle and leave the entry inactive.
// Each property is a clocked assertion of one expression (Verilator and Yosys/sby). Checks
// start at the first rising clk that samples rst_n low (chk_rst_seen_q).

module ehn_snp_col_chk #(
  parameter N_CCP     = 8,
  parameter TRK_DEPTH = 128,
  parameter TRK_W     = 7
) (
  input wire                       clk,
  input wire                       rst_n,
  input wire                       ld_valid_i,
  input wire [          TRK_W-1:0] ld_trk_i,
  input wire [          N_CCP-1:0] ld_inv_i,
  input wire                       ld_fwd_i,
  input wire [      TRK_DEPTH-1:0] active_i,
  input wire [TRK_DEPTH*N_CCP-1:0] inv_i,
  input wire [      TRK_DEPTH-1:0] fwd_i,
  input wire [      TRK_DEPTH-1:0] rly_en_i,
  input wire [TRK_DEPTH*N_CCP-1:0] rly_i,
  input wire [      TRK_DEPTH-1:0] done_i
);

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset.
  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  reg [TRK_DEPTH-1:0] chk_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_done_q <= {TRK_DEPTH{1'b0}};
    end else begin
      chk_done_q <= done_i;
    end
  end

  // Per entry: state present while inactive, relay bits without relaying.
  wire [TRK_DEPTH-1:0] chk_stale;
  wire [TRK_DEPTH-1:0] chk_rly_bad;

  genvar ent;
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
      wire [N_CCP-1:0] inv = inv_i[ent*N_CCP+:N_CCP];
      wire [N_CCP-1:0] rly = rly_i[ent*N_CCP+:N_CCP];
      assign chk_stale[ent] = !active_i[ent] &&
                              ((inv != {N_CCP{1'b0}}) || fwd_i[ent] || rly_en_i[ent] ||
                               (rly != {N_CCP{1'b0}}));
      assign chk_rly_bad[ent] = !rly_en_i[ent] && (rly != {N_CCP{1'b0}});
    end
  endgenerate

  col_load_inactive :
  assert property (@(posedge clk) chk_off || !ld_valid_i || !active_i[ld_trk_i])
  else $error("ehn_snp_col_chk: action for an entry whose collection is not finished");

  col_load_expects :
  assert property (@(posedge clk) chk_off || !ld_valid_i || ld_fwd_i || (ld_inv_i != {N_CCP{1'b0}}))
  else $error("ehn_snp_col_chk: load with nothing expected");

  col_inactive_clear :
  assert property (@(posedge clk) chk_off || (chk_stale == {TRK_DEPTH{1'b0}}))
  else $error("ehn_snp_col_chk: inactive entry holds collection state");

  col_rly_only_relaying :
  assert property (@(posedge clk) chk_off || (chk_rly_bad == {TRK_DEPTH{1'b0}}))
  else $error("ehn_snp_col_chk: relay pending on an entry that does not relay");

  col_inv_rly_exclusive :
  assert property (@(posedge clk) chk_off || ((inv_i & rly_i) == {(TRK_DEPTH * N_CCP) {1'b0}}))
  else $error("ehn_snp_col_chk: Inv-Ack both expected and waiting for relay");

  col_done_pulse :
  assert property (@(posedge clk) chk_off || ((done_i & chk_done_q) == {TRK_DEPTH{1'b0}}))
  else $error("ehn_snp_col_chk: done longer than one cycle");

  col_done_inactive :
  assert property (@(posedge clk) chk_off || ((done_i & active_i) == {TRK_DEPTH{1'b0}}))
  else $error("ehn_snp_col_chk: done while the entry is active");

endmodule
