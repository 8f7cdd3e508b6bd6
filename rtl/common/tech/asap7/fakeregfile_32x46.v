// fakeregfile_32x46: simulation model of the ASAP7 macro of that name (32 words of 46 bits,
// one read and one write port, per-bit write mask), with its LEF pin names. The platform's
// own verilog model of this macro has one port and does not match it. Not synthesized:
// synthesis reads the macro as a black box from its liberty file.
// Behaviour: ehn_asap7_fakeregfile_model. Latency: one cycle from a read to rdata_out.

module fakeregfile_32x46 (
  // Write port
  input  wire        wclk,
  input  wire        wen_in,
  input  wire [ 4:0] waddr_in,
  input  wire [45:0] wdata_in,
  input  wire [45:0] wmask_in,
  // Read port
  input  wire        rclk,
  input  wire        ren_in,
  input  wire [ 4:0] raddr_in,
  output wire [45:0] rdata_out
);

  ehn_asap7_fakeregfile_model #(
    .WORDS (32),
    .BITS  (46),
    .ADDR_W(5)
  ) u_model (
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in),
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out)
  );

endmodule
