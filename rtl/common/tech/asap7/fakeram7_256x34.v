// fakeram7_256x34: simulation model of the ASAP7 macro of that name (256 words of 34 bits,
// one port, no write mask), with its LEF pin names. Not synthesized: synthesis reads the
// macro as a black box from its liberty file. Behaviour: ehn_asap7_fakeram_model.
// Latency: one cycle from a read to rd_out. Handshakes: none.

module fakeram7_256x34 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [ 7:0] addr_in,
  input  wire [33:0] wd_in,
  output wire [33:0] rd_out
);

  ehn_asap7_fakeram_model #(
    .WORDS (256),
    .BITS  (34),
    .ADDR_W(8)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
