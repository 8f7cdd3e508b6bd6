// ehn_arb_fair_chk: bounded waiting of an arbiter, bound to every ehn_rr_arb and ehn_wrr_arb
// (ehn_blocks_bind.sv). Checked: a requester that keeps requesting is granted within a bound
// of takes that go to the others. Round robin (WEIGHTED = 0): N-1 takes. Weighted round robin
// (WEIGHTED = 1): the sum of the other requesters' weights, a weight of 0 counted as 1 (each
// other requester has at most one turn, the current holder the rest of its turn). A waiting
// count restarts when the weights change (configuration writes).
// Cover points: two or more requesters asking at a take; a requester served after waiting
// the whole bound.
// Concurrent SVA for simulation (Verilator --assert); with FORMAL defined the same properties
// are immediate assertions in a clocked block, the form that Yosys/sby proves.
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q).

module ehn_arb_fair_chk #(
  parameter N        = 4,
  parameter WEIGHT_W = 1,
  parameter WEIGHTED = 0
) (
  input wire                  clk,
  input wire                  rst_n,
  input wire [         N-1:0] req_i,
  input wire [         N-1:0] gnt_i,
  input wire                  take_i,
  input wire [N*WEIGHT_W-1:0] weight_i
);

  localparam WAIT_W = WEIGHT_W + $clog2(N + 1) + 1;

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

  reg [N*WEIGHT_W-1:0] chk_weight_q;
  wire chk_weight_chg = WEIGHTED && (weight_i != chk_weight_q);
  wire chk_take = take_i && (gnt_i != {N{1'b0}});
  wire chk_contend = chk_take && ((req_i & (req_i - 1'b1)) != {N{1'b0}});

  // Effective weights (0 counts as 1) and their sum.
  reg [WAIT_W-1:0] chk_eff[0:N-1];
  reg [WAIT_W-1:0] chk_sum;
  integer w_j;
  always @* begin
    chk_sum = {WAIT_W{1'b0}};
    for (w_j = 0; w_j < N; w_j = w_j + 1) begin
      chk_eff[w_j] = 1;
      if (WEIGHTED && (weight_i[w_j*WEIGHT_W+:WEIGHT_W] > 1)) begin
        chk_eff[w_j] = {{(WAIT_W - WEIGHT_W) {1'b0}}, weight_i[w_j*WEIGHT_W+:WEIGHT_W]};
      end
      chk_sum = chk_sum + chk_eff[w_j];
    end
  end

  always @(posedge clk) begin
    chk_weight_q <= weight_i;
  end

  genvar req_g;
  generate
    for (req_g = 0; req_g < N; req_g = req_g + 1) begin : g_req
      reg  [WAIT_W-1:0] wait_q;
      wire [WAIT_W-1:0] bound = chk_sum - chk_eff[req_g];
      wire              served = chk_take && gnt_i[req_g];
      wire              passed = chk_take && req_i[req_g] && !gnt_i[req_g];
      wire              wait_ok = wait_q <= bound;

      always @(posedge clk) begin
        if (chk_off || !req_i[req_g] || served || chk_weight_chg) begin
          wait_q <= {WAIT_W{1'b0}};
        end else if (passed && (wait_q != {WAIT_W{1'b1}})) begin
          wait_q <= wait_q + 1'b1;
        end
      end

`ifndef FORMAL
      arb_wait_bound :
      assert property (@(posedge clk) disable iff (chk_off || chk_weight_chg) wait_ok)
      else $error("ehn_arb_fair_chk: requester %0d passed over more than %0d takes", req_g, bound);

      arb_served_at_bound_cov :
      cover property (@(posedge clk) disable iff (chk_off) served && (wait_q == bound) &&
                      (bound != 0));
`else
      always @(posedge clk) begin
        if (!chk_off && !chk_weight_chg) begin
          arb_wait_bound_f : assert (wait_ok);
        end
      end
`endif
    end
  endgenerate

`ifndef FORMAL
  arb_contend_cov :
  cover property (@(posedge clk) disable iff (chk_off) chk_contend);
`endif

endmodule
