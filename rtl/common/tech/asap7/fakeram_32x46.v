// fakeram_32x46: simulation model of the ASAP7 macro of that name (32 words of 46 bits,
// one port, no write mask), with its LEF pin names. Not synthesized: synthesis reads the
// macro as a black box from its liberty file. Behaviour: ehn_asap7_fakeram_model.
// Latency: one cycle from a read to rd_out. Handshakes: none.

module fakeram_32x46 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [ 4:0] addr_in,
  input  wire [45:0] wd_in,
  output wire [45:0] rd_out
);

  ehn_asap7_fakeram_model #(
    .WORDS (32),
    .BITS  (46),
    .ADDR_W(5)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
