// ehn_snp_q_chk: invariants of one port's snoop queue (ehn_snp_q), bound to every instance
// (ehn_snp_bind.sv).
// Checked: a word written into the output queue (a RAM word arriving, or a push going
// straight there) always finds it not full (the read-ahead rule of ehn_snp_q counts the word
// on its way); a push into the RAM finds it not full (the caller pushes only while
// push_ready_o).
// Each property is a clocked assertion of one expression (Verilator and Yosys/sby). Checks
// start at the first rising clk that samples rst_n low (chk_rst_seen_q).

module ehn_snp_q_chk #(
  parameter OUTQ_CNT_W = 2,
  parameter RAM_CNT_W  = 8
) (
  input wire                 clk,
  input wire                 rst_n,
  input wire                 outq_valid_i,
  input wire                 outq_ready_i,
  input wire                 ram_push_i,
  input wire [RAM_CNT_W-1:0] ram_cnt_i,
  input wire [RAM_CNT_W-1:0] ram_full_i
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

  sq_outq_room :
  assert property (@(posedge clk) chk_off || !outq_valid_i || outq_ready_i)
  else $error("ehn_snp_q_chk: snoop written into a full output queue");

  sq_ram_room :
  assert property (@(posedge clk) chk_off || !ram_push_i || (ram_cnt_i != ram_full_i))
  else $error("ehn_snp_q_chk: snoop written into a full queue RAM");

endmodule
