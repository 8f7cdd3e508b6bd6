// ehn_sf_store_rf: snoop-filter row storage in one 1R1W register file (ehn_ram_2p), for
// ehn_sf_store. A read and a write are taken in every cycle; there is no write buffer.
// Read: rd_valid_i reads the row of rd_set_i; rd_row_o has it in the next cycle. A write of
// the same set in the read's cycle: the RAM's read data is undefined then, so the written
// row is registered and returned instead (the newest row of the set).
// Write: wr_valid_i writes wr_row_i at wr_set_i, always taken.
// Reset sweep: while sweep_i is high the write port writes empty_row_i at sweep_addr_i (one
// row per cycle, driven by ehn_sf_store); the caller issues no read or write then.
// Latency: read data one cycle after the read. Handshakes: none.

module ehn_sf_store_rf #(
  parameter SETS  = 64,  // sets (RAM words), power of 2, at least 2
  parameter ROW_W = 189  // bits of one stored row
) (
  input  wire                    clk,
  input  wire                    rst_n,
  // Reset sweep (from ehn_sf_store)
  input  wire                    sweep_i,
  input  wire [$clog2(SETS)-1:0] sweep_addr_i,
  input  wire [       ROW_W-1:0] empty_row_i,
  // Read
  input  wire                    rd_valid_i,
  input  wire [$clog2(SETS)-1:0] rd_set_i,
  output wire [       ROW_W-1:0] rd_row_o,
  // Write
  input  wire                    wr_valid_i,
  input  wire [$clog2(SETS)-1:0] wr_set_i,
  input  wire [       ROW_W-1:0] wr_row_i
);

  localparam SET_W = $clog2(SETS);

  // Write port: the sweep, else the update's write.
  wire             ram_wr_en = sweep_i || wr_valid_i;
  wire [SET_W-1:0] ram_wr_addr = sweep_i ? sweep_addr_i : wr_set_i;
  wire [ROW_W-1:0] ram_wr_data = sweep_i ? empty_row_i : wr_row_i;
  wire [ROW_W-1:0] ram_rd_data;

  ehn_ram_2p #(
    .DEPTH(SETS),
    .WIDTH(ROW_W)
  ) u_ram (
    .clk      (clk),
    .rd_en_i  (rd_valid_i),
    .rd_addr_i(rd_set_i),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_data)
  );

  // Same-set write in the read's cycle: return the written row.
  wire             byp_d = rd_valid_i && wr_valid_i && (rd_set_i == wr_set_i);
  reg              byp_q;
  reg  [ROW_W-1:0] byp_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_q <= 1'b0;
    end else begin
      byp_q <= byp_d;
    end
  end

  always @(posedge clk) begin
    if (byp_d) begin
      byp_row_q <= wr_row_i;
    end
  end

  assign rd_row_o = byp_q ? byp_row_q : ram_rd_data;

endmodule
