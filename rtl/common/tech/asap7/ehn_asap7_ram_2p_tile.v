// ehn_asap7_ram_2p_tile: one ASAP7 fakeregfile macro (1R1W), chosen by index, for ehn_ram_2p.
// MACRO is the index of ehn_ram_2p's macro table; ADDR_W and BITS are that macro's address
// and data widths. Pins are the LEF pins of the fakeregfile macros; both ports run on clk and
// the write mask is tied high (ehn_ram_2p has no write mask). Synthesis reads the macros as
// black boxes from their liberty files; simulation and lint read rtl/common/common_sim.f.
// Latency: one cycle from a read to rd_data_o. Handshakes: none.

module ehn_asap7_ram_2p_tile #(
  parameter MACRO  = 2,
  parameter ADDR_W = 7,
  parameter BITS   = 64
) (
  input  wire              clk,
  // Read port
  input  wire              rd_en_i,
  input  wire [ADDR_W-1:0] rd_addr_i,
  output wire [  BITS-1:0] rd_data_o,
  // Write port
  input  wire              wr_en_i,
  input  wire [ADDR_W-1:0] wr_addr_i,
  input  wire [  BITS-1:0] wr_data_i
);

  generate
    if (MACRO < 0 || MACRO > 2) begin : g_bad_macro
      $error("ehn_asap7_ram_2p_tile: MACRO must be 0 to 2");
    end
  endgenerate

  wire [BITS-1:0] tile_wmask = {BITS{1'b1}};

  generate
    if (MACRO == 0) begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (tile_wmask),
        .rclk     (clk),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o)
      );
    end else if (MACRO == 1) begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (tile_wmask),
        .rclk     (clk),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o)
      );
    end else begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
        .wclk     (clk),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (tile_wmask),
        .rclk     (clk),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o)
      );
    end
  endgenerate

endmodule
