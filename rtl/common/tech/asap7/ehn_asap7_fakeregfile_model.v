// ehn_asap7_fakeregfile_model: simulation model of an ASAP7 fakeregfile macro (1R1W).
// Not synthesized: synthesis reads the macros as black boxes from their liberty files.
// Write port: on a rising wclk with wen_in high, the bits of wdata_in whose wmask_in bit is
// high are written at waddr_in (the mask is taken as active high; ehn_ram_2p ties it high).
// Read port: on a rising rclk with ren_in high, raddr_in is read into rdata_out, which keeps
// its value otherwise. A read of the address written on the same edge returns the old word
// here; the macro does not define it, and ehn_ram_2p calls that read undefined.
// Latency: one cycle from a read to rdata_out. Handshakes: none.

module ehn_asap7_fakeregfile_model #(
  parameter WORDS  = 128,
  parameter BITS   = 64,
  parameter ADDR_W = 7
) (
  // Write port
  input  wire              wclk,
  input  wire              wen_in,
  input  wire [ADDR_W-1:0] waddr_in,
  input  wire [  BITS-1:0] wdata_in,
  input  wire [  BITS-1:0] wmask_in,
  // Read port
  input  wire              rclk,
  input  wire              ren_in,
  input  wire [ADDR_W-1:0] raddr_in,
  output wire [  BITS-1:0] rdata_out
);

  generate
    if ((1 << ADDR_W) != WORDS) begin : g_bad_words
      $error("ehn_asap7_fakeregfile_model: WORDS must be 2^ADDR_W");
    end
  endgenerate

  reg [BITS-1:0] mem_q[0:WORDS-1];
  reg [BITS-1:0] rd_q;

  always @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rd_q <= mem_q[raddr_in];
    end
  end

  assign rdata_out = rd_q;

endmodule
