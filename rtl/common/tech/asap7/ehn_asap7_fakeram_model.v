// ehn_asap7_fakeram_model: simulation model of an ASAP7 one-port fakeram macro.
// Not synthesized: synthesis reads the macros as black boxes from their liberty files.
// On a rising clk with ce_in high: we_in high writes wd_in at addr_in (no write mask, no
// read); we_in low reads addr_in into rd_out. rd_out keeps its value in every other cycle.
// The liberty files give no behaviour for a write cycle or an idle cycle; ehn_ram_1p defines
// rdata_o only after a read, so callers do not depend on this model's hold.
// Latency: one cycle from a read to rd_out. Handshakes: none.

module ehn_asap7_fakeram_model #(
  parameter WORDS  = 256,
  parameter BITS   = 256,
  parameter ADDR_W = 8
) (
  input  wire              clk,
  input  wire              ce_in,
  input  wire              we_in,
  input  wire [ADDR_W-1:0] addr_in,
  input  wire [  BITS-1:0] wd_in,
  output wire [  BITS-1:0] rd_out
);

  generate
    if ((1 << ADDR_W) != WORDS) begin : g_bad_words
      $error("ehn_asap7_fakeram_model: WORDS must be 2^ADDR_W");
    end
  endgenerate

  reg [BITS-1:0] mem_q[0:WORDS-1];
  reg [BITS-1:0] rd_q;

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_q <= mem_q[addr_in];
    end
  end

  assign rd_out = rd_q;

endmodule
