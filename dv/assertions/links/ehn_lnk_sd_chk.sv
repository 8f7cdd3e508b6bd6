// ehn_lnk_sd_chk: the forwarded snoop data links (SNP_CLEAN / SNP_DIRTY beats), ingress to
// direct transfer, one per coherent port (doc/architecture.rst, Direct transfer of forwarded
// data): per port, valid held until ready, beat stable while stalled, valid known out of
// reset (ehn_hs_chk). Bound in ehn_top by ehn_top_link_bind.sv; port n at [n*W +: W].
// Latency: none (checker only). Handshakes: observes sd_valid[n] / sd_ready[n].

module ehn_lnk_sd_chk #(
  parameter N      = 2,
  parameter OPC_W  = 2,
  parameter HID_W  = 7,
  parameter BEAT_W = 256
) (
  input wire                clk,
  input wire                rst_n,
  // Forwarded data, per port
  input wire [       N-1:0] valid_i,
  input wire [       N-1:0] ready_i,
  input wire [ N*OPC_W-1:0] opcode_i,
  input wire [ N*HID_W-1:0] hid_i,
  input wire [       N-1:0] beat_i,
  input wire [N*BEAT_W-1:0] data_i,
  input wire [       N-1:0] poison_i
);

  genvar n;
  generate
    for (n = 0; n < N; n = n + 1) begin : g_port
      ehn_hs_chk #(
        .WIDTH(OPC_W + HID_W + 2 + BEAT_W)
      ) u_hs (
        .clk(clk),
        .rst_n(rst_n),
        .valid_i(valid_i[n]),
        .ready_i(ready_i[n]),
        .data_i({
          opcode_i[n*OPC_W+:OPC_W],
          hid_i[n*HID_W+:HID_W],
          beat_i[n],
          poison_i[n],
          data_i[n*BEAT_W+:BEAT_W]
        })
      );
    end
  endgenerate

endmodule
