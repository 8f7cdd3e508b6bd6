// ehn_trk_frep: tracker free event for the ingress's credit accounting.
// A request entry (victim entries excluded by req_mask_i) that frees sets its report flag;
// every cycle the lowest flagged entry is taken (its flag clears) into a registered one-hot
// select, and in the next cycle that entry's requester is registered into free_src_o with
// free_valid_o. An entry whose flag is set is reported as not allocatable (rep_pend_o), so
// its src field still holds the freed request's requester when it is read.
// Latency: free in cycle f, free_valid_o in f+2 when no other report waits; the entry is
// allocatable from f+2 (its flag clears in f+1). At most one report per cycle; every freed
// request entry is reported exactly once.
// Timing: the lowest-set select is a prefix OR over the flags (registers only) into the
// one-hot register; the src select is an AND-OR over the entries behind that register.
// Handshakes: none; free_valid_o is a one-cycle event.

module ehn_trk_frep (
  clk,
  rst_n,
  ent_free_i,
  req_mask_i,
  ent_src_i,
  rep_pend_o,
  free_valid_o,
  free_src_o
);

  parameter TRK_DEPTH = 16;  // entries
  parameter SRC_W = 5;  // requester field width

  input wire clk;
  input wire rst_n;
  input wire [TRK_DEPTH-1:0] ent_free_i;  // entries freeing this cycle
  input wire [TRK_DEPTH-1:0] req_mask_i;  // request entries (reported when they free)
  input wire [TRK_DEPTH*SRC_W-1:0] ent_src_i;  // requester of every entry
  output wire [TRK_DEPTH-1:0] rep_pend_o;  // next cycle: entry waits for its report
  output reg free_valid_o;  // a freed request entry is reported
  output reg [SRC_W-1:0] free_src_o;  // ... its requester

  reg  [TRK_DEPTH-1:0] fr_pend_q;  // freed, not yet taken for a report
  reg  [TRK_DEPTH-1:0] fr_take_q;  // taken last cycle (one-hot or zero)
  wire [TRK_DEPTH-1:0] fr_take;
  wire [TRK_DEPTH-1:0] fr_pend_d;
  // Prefix-OR output of the lowest-set select; only the one-hot output is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_DEPTH-1:0] fr_above;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest flagged entry, from registers only.
  ehn_first_one #(
    .N(TRK_DEPTH)
  ) u_first (
    .vec_i  (fr_pend_q),
    .first_o(fr_take),
    .above_o(fr_above)
  );

  assign fr_pend_d  = (fr_pend_q & ~fr_take) | (ent_free_i & req_mask_i);
  assign rep_pend_o = fr_pend_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_pend_q    <= {TRK_DEPTH{1'b0}};
      fr_take_q    <= {TRK_DEPTH{1'b0}};
      free_valid_o <= 1'b0;
    end else begin
      fr_pend_q    <= fr_pend_d;
      fr_take_q    <= fr_take;
      free_valid_o <= |fr_take_q;
    end
  end

  // Requester of the entry taken last cycle: AND-OR over the one-hot select.
  reg     [SRC_W-1:0] fr_src_sel;
  integer             ent_i;

  always @* begin
    fr_src_sel = {SRC_W{1'b0}};
    for (ent_i = 0; ent_i < TRK_DEPTH; ent_i = ent_i + 1) begin
      fr_src_sel = fr_src_sel | (ent_src_i[ent_i*SRC_W+:SRC_W] & {SRC_W{fr_take_q[ent_i]}});
    end
  end

  always @(posedge clk) begin
    if (|fr_take_q) begin
      free_src_o <= fr_src_sel;
    end
  end

endmodule
