// ehn_asap7_ram_1p_tile: one ASAP7 one-port fakeram macro, chosen by index, for ehn_ram_1p.
// MACRO is the index of ehn_ram_1p's macro table; ADDR_W and BITS are that macro's address
// and data widths (ehn_ram_1p derives them from the same table). Pins are the LEF pins of the
// fakeram macros: clk, ce_in (access enable), we_in (write, else read), addr_in, wd_in,
// rd_out. Synthesis reads the macros as black boxes from their liberty files; simulation and
// lint read the models listed in rtl/common/common_sim.f.
// Latency: one cycle from a read to rdata_o. Handshakes: none.

module ehn_asap7_ram_1p_tile #(
  parameter MACRO  = 7,
  parameter ADDR_W = 8,
  parameter BITS   = 256
) (
  input  wire              clk,
  // Macro port
  input  wire              ce_i,
  input  wire              we_i,
  input  wire [ADDR_W-1:0] addr_i,
  input  wire [  BITS-1:0] wdata_i,
  output wire [  BITS-1:0] rdata_o
);

  generate
    if (MACRO < 0 || MACRO > 14) begin : g_bad_macro
      $error("ehn_asap7_ram_1p_tile: MACRO must be 0 to 14");
    end
  endgenerate

  generate
    if (MACRO == 0) begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 1) begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 2) begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 3) begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 4) begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 5) begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 6) begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 7) begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 8) begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 9) begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 10) begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 11) begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 12) begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 13) begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (MACRO == 14) begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
        .clk    (clk),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end
  endgenerate

endmodule
