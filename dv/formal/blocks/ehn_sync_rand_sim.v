// Simulation model of ehn_sync with metastability, for the crossing's random bench (substituted
// for rtl/common/ehn_sync.v by cdc_rr_tb.f; same module name, parameters and ports). At an edge
// of clk, each bit of d_i that changed since the previous edge of clk enters the first stage as
// its old or its new level, chosen at random ($urandom, so the run's seed decides), each bit on
// its own: a change inside the setup window resolves to either level. An unchanged bit is taken
// as it is. The second stage copies the first, so q_o follows a change of d_i after two or three
// clk edges, each bit on its own. A pulse of d_i that starts and ends between two edges of clk
// is not seen. Reset loads RESET_VAL into both stages, as in the cell; the input sample keeps
// following d_i in reset. With +sync_trace each random pick is printed (instance, time, bits).
// Latency: two to three clk edges. Handshakes: none.

module ehn_sync #(
  parameter             WIDTH     = 1,
  parameter [WIDTH-1:0] RESET_VAL = {WIDTH{1'b0}}
) (
  // Destination clock and reset
  input  wire             clk,
  input  wire             rst_n,
  // Asynchronous input and synchronized output
  input  wire [WIDTH-1:0] d_i,
  output wire [WIDTH-1:0] q_o
);

  reg     [WIDTH-1:0] sync_last_q;  // d_i at the previous edge of clk
  reg     [WIDTH-1:0] sync_meta_q;
  reg     [WIDTH-1:0] sync_out_q;
  reg     [WIDTH-1:0] sync_pick_new;  // per changed bit: resolves to the new level
  wire    [WIDTH-1:0] sync_chg;
  reg                 sync_trace;
  integer             sync_bit;

  initial begin
    sync_trace = $test$plusargs("sync_trace");
  end

  assign sync_chg = d_i ^ sync_last_q;

  always @(posedge clk) begin
    sync_last_q <= d_i;
    if (sync_trace && !rst_n && (sync_chg != {WIDTH{1'b0}})) begin
      $display("%0t sync %m: %b to %b in reset", $time, sync_last_q, d_i);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VAL;
      sync_out_q  <= RESET_VAL;
    end else begin
      // Changed bits resolve at random; random numbers are drawn only when a bit changed.
      sync_pick_new = {WIDTH{1'b1}};
      if (sync_chg != {WIDTH{1'b0}}) begin
        for (sync_bit = 0; sync_bit < WIDTH; sync_bit = sync_bit + 1) begin
          sync_pick_new[sync_bit] = ($urandom & 1) != 0;
        end
        if (sync_trace) begin
          $display("%0t sync %m: %b to %b, resolved new %b", $time, sync_last_q, d_i,
                   sync_pick_new & sync_chg);
        end
      end
      sync_meta_q <= (d_i & ~sync_chg) | (sync_chg & ((d_i & sync_pick_new) |
                                                      (sync_last_q & ~sync_pick_new)));
      sync_out_q <= sync_meta_q;
    end
  end

  assign q_o = sync_out_q;

endmodule
