// ehn_at_rt_chk: properties of the atomic unit's old-line return (rt_*, to direct transfer;
// doc/units/atomic.rst, Ports). The channel is valid/ready (ehn_hs_chk). The return and the
// write-back of one output-buffer head are offered together and taken independently: while
// both are offered they name the same entry.
// Checks start at the first rising clk that samples rst_n low.
// Latency: none (checker only). Handshakes: observes rt_* and the write-back's valid and entry.

module ehn_at_rt_chk #(
  parameter TRK_DEPTH = 16
) (
  input wire                         clk,
  input wire                         rst_n,
  // Old-line return
  input wire                         rt_valid_i,
  input wire                         rt_ready_i,
  input wire [$clog2(TRK_DEPTH)-1:0] rt_trk_i,
  input wire [                  3:0] rt_port_i,
  input wire [                  5:0] rt_txnid_i,
  input wire [                511:0] rt_data_i,
  input wire                         rt_poison_i,
  // Write-back of the same head
  input wire                         wb_valid_i,
  input wire [$clog2(TRK_DEPTH)-1:0] wb_trk_i
);

  localparam TRK_W = $clog2(TRK_DEPTH);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  ehn_hs_chk #(
    .WIDTH(TRK_W + 4 + 6 + 512 + 1)
  ) u_hs_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(rt_valid_i),
    .ready_i(rt_ready_i),
    .data_i ({rt_trk_i, rt_port_i, rt_txnid_i, rt_data_i, rt_poison_i})
  );

  rt_same_head :
  assert property (@(posedge clk) disable iff (chk_off)
    rt_valid_i && wb_valid_i |-> rt_trk_i == wb_trk_i)
  else
    $error(
        "ehn_at_rt_chk: return names entry %0d while the write-back offers entry %0d",
        rt_trk_i,
        wb_trk_i
    );

endmodule
