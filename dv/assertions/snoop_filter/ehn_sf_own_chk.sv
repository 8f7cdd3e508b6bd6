// ehn_sf_own_chk: rules of the snoop filter's own reads (ehn_sf_iso), from
// doc/units/snoop_filter.rst, Isolation sweep and Set fence and software clear. Per cycle out
// of reset:
// - a taken slot (take_o, lk_ready_o low) comes at most once per SLOT_PERIOD cycles;
// - an own read is issued only while the sweep runs or a clear is due, with none in flight;
// - a way is marked or cleared only in the U cycle of an own read, never both, and a clear
//   only while one is due;
// - the sets left never exceed SF_SETS, and the sweep runs exactly while some are left.
// Checked from the first rising clk that samples rst_n low on (random initial state before).

module ehn_sf_own_chk #(
  parameter SF_SETS     = 2048,
  parameter SLOT_PERIOD = 8
) (
  input wire                     clk,
  input wire                     rst_n,
  input wire                     take_i,
  input wire                     rd_i,
  input wire                     active_i,
  input wire [              3:0] pipe_i,
  input wire                     mark_i,
  input wire                     clr_i,
  input wire                     clr_busy_i,
  input wire                     busy_i,
  input wire [$clog2(SF_SETS):0] left_i
);

  reg        chk_rst_seen_q;
  reg  [4:0] chk_since_q;  // cycles since the last taken slot, saturating
  wire       chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_q <= 5'd31;
    end else begin
      chk_since_q <= take_i ? 5'd0 : ((chk_since_q == 5'd31) ? chk_since_q : chk_since_q + 5'd1);
    end
  end

  take_period :
  assert property (@(posedge clk) disable iff (chk_off) take_i |-> (chk_since_q >= SLOT_PERIOD - 1))
  else $error("ehn_sf_own_chk: two taken slots less than SLOT_PERIOD cycles apart");

  read_one :
  assert property (@(posedge clk) disable iff (chk_off) rd_i |-> (active_i && (pipe_i == 4'd0)))
  else $error("ehn_sf_own_chk: an own read without a sweep or clear due, or with one in flight");

  write_in_u :
  assert property (@(posedge clk) disable iff (chk_off)
    (mark_i || clr_i) |-> (pipe_i[3] && !(mark_i && clr_i)))
  else $error("ehn_sf_own_chk: a mark or clear outside an own read's U cycle, or both");

  clr_due :
  assert property (@(posedge clk) disable iff (chk_off) clr_i |-> clr_busy_i)
  else $error("ehn_sf_own_chk: a clear written with no clear due");

  left_range :
  assert property (@(posedge clk) disable iff (chk_off)
    (left_i <= SF_SETS) && (busy_i == (left_i != 0)))
  else $error("ehn_sf_own_chk: sets left out of range or disagreeing with busy");

endmodule
