// ehn_at_rt_chk: properties of the atomic unit's old-line return (rt_*, to direct transfer;
// doc/units/atomic.rst, Ports). The channel is valid/ready (ehn_hs_chk): valid held and
// payload stable until ready. The return leaves from its own buffer, independently of the
// write-back, so no property relates the two.
// Latency: none (checker only). Handshakes: observes rt_*.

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
  input wire                         rt_poison_i
);

  localparam TRK_W = $clog2(TRK_DEPTH);

  ehn_hs_chk #(
    .WIDTH(TRK_W + 4 + 6 + 512 + 1)
  ) u_hs_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(rt_valid_i),
    .ready_i(rt_ready_i),
    .data_i ({rt_trk_i, rt_port_i, rt_txnid_i, rt_data_i, rt_poison_i})
  );

endmodule
