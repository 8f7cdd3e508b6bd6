// ehn_lnk_irsp_chk: the ingress responses (RETRY, CREDIT, ERR) to the RSP output, one link
// per coherent port (doc/architecture.rst, Home-to-client RSP output): per port, valid held
// until ready, payload stable while stalled, valid known out of reset (ehn_hs_chk). Bound in
// ehn_top by ehn_top_link_bind.sv; port n of each vector at [n*W +: W].
// Latency: none (checker only). Handshakes: observes irsp_valid[n] / irsp_ready[n].

module ehn_lnk_irsp_chk #(
  parameter N     = 2,
  parameter OPC_W = 3,
  parameter TXN_W = 6
) (
  input wire               clk,
  input wire               rst_n,
  // Ingress responses, per port
  input wire [      N-1:0] valid_i,
  input wire [      N-1:0] ready_i,
  input wire [N*OPC_W-1:0] opcode_i,
  input wire [N*TXN_W-1:0] txnid_i,
  input wire [      N-1:0] class_i
);

  genvar n;
  generate
    for (n = 0; n < N; n = n + 1) begin : g_port
      ehn_hs_chk #(
        .WIDTH(OPC_W + TXN_W + 1)
      ) u_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid_i(valid_i[n]),
        .ready_i(ready_i[n]),
        .data_i ({opcode_i[n*OPC_W+:OPC_W], txnid_i[n*TXN_W+:TXN_W], class_i[n]})
      );
    end
  endgenerate

endmodule
