// fakeram7_64x21: simulation model of the ASAP7 macro of that name (64 words of 21 bits,
// one port, no write mask), with its LEF pin names. Not synthesized: synthesis reads the
// macro as a black box from its liberty file. Behaviour: ehn_asap7_fakeram_model.
// Latency: one cycle from a read to rd_out. Handshakes: none.

module fakeram7_64x21 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [ 5:0] addr_in,
  input  wire [20:0] wd_in,
  output wire [20:0] rd_out
);

  ehn_asap7_fakeram_model #(
    .WORDS (64),
    .BITS  (21),
    .ADDR_W(6)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
