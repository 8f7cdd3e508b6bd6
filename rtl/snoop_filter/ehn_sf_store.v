// ehn_sf_store: set-row storage of the snoop filter, with its reset sweep. The RAM kind is
// chosen from SETS at elaboration: up to RF_MAX_SETS (256) sets one 1R1W register file
// (ehn_sf_store_rf: a read and a write every cycle, no write buffer, full_o always low);
// more sets one-port banks with a write buffer (ehn_sf_store_bank): one bank per 256 sets,
// at least 4 and at most 8, and never more than BANKS.
// Read: rd_valid_i reads the row of rd_set_i; rd_row_o has it in the next cycle. The row
// returned is the newest one, including a write of the same set in the read's cycle.
// Write: wr_valid_i writes the whole row wr_row_i of wr_set_i; it is always taken.
// full_o: one-port banks only, the write buffer is full; the caller issues no read while it
// is high.
// Reset sweep: after reset every row is written with empty_row_i, one row per bank and cycle
// (SETS/banks cycles; SETS for the register file) with busy_o high; no read or write then.
// Latency: read data one cycle after the read. Handshakes: none (the caller holds the rules).

module ehn_sf_store #(
  parameter SETS     = 2048,  // sets, power of 2, at least 2 (one-port: at least 2*banks)
  parameter BANKS    = 8,     // most one-port banks, power of 2, at least 2
  parameter ROW_W    = 741,   // bits of one stored row
  parameter WB_DEPTH = 4      // write-buffer entries of one-port banks, at least 1
) (
  input  wire                    clk,
  input  wire                    rst_n,
  // Reset sweep
  input  wire [       ROW_W-1:0] empty_row_i,  // row written into every set after reset
  output wire                    busy_o,       // sweep in progress
  // Read: request (lookup stage L0) and data (stage L1)
  input  wire                    rd_valid_i,
  input  wire [$clog2(SETS)-1:0] rd_set_i,
  output wire [       ROW_W-1:0] rd_row_o,     // row of the set read in the previous cycle
  // Write (update stage W)
  input  wire                    wr_valid_i,
  input  wire [$clog2(SETS)-1:0] wr_set_i,
  input  wire [       ROW_W-1:0] wr_row_i,
  output wire                    full_o        // write buffer full: issue no read
);

  localparam SET_W = $clog2(SETS);
  // Register file up to two depth tiles of the deepest ASAP7 register-file macro (128 words).
  localparam RF_MAX_SETS = 256;
  localparam USE_RF = (SETS <= RF_MAX_SETS) ? 1 : 0;
  // Bank count: one bank per 256 sets (the depth of the widest one-port macro), at least 4
  // so that a buffered row finds a bank that is neither read nor written, at most 8, and at
  // most BANKS.
  localparam BANKS_PER_256 = SETS / 256;
  localparam BANKS_SIZE = (BANKS_PER_256 < 4) ? 4 : (BANKS_PER_256 > 8) ? 8 : BANKS_PER_256;
  localparam N_BANKS = USE_RF ? 1 : (BANKS_SIZE > BANKS) ? BANKS : BANKS_SIZE;
  localparam SWEEP_ROWS = SETS / N_BANKS;
  localparam SWEEP_W = (SWEEP_ROWS > 1) ? $clog2(SWEEP_ROWS) : 1;

  generate
    if (SETS < 2 || (1 << SET_W) != SETS) begin : g_bad_sets
      $error("ehn_sf_store: SETS must be a power of 2, at least 2");
    end
    if (BANKS < 2 || (BANKS & (BANKS - 1)) != 0) begin : g_bad_banks
      $error("ehn_sf_store: BANKS must be a power of 2, at least 2");
    end
    if (!USE_RF && SWEEP_ROWS < 2) begin : g_bad_rows
      $error("ehn_sf_store: a one-port store needs SETS of at least twice its bank count");
    end
    if (WB_DEPTH < 1) begin : g_bad_wb
      $error("ehn_sf_store: WB_DEPTH must be at least 1");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Reset sweep: one row of every bank per cycle, SWEEP_ROWS cycles
  // -------------------------------------------------------------------------
  reg               sweep_q;
  reg               sweep_d;
  reg [SWEEP_W-1:0] sweep_cnt_q;
  reg [SWEEP_W-1:0] sweep_cnt_d;

  always @* begin
    sweep_d     = sweep_q;
    sweep_cnt_d = sweep_cnt_q;
    if (sweep_q) begin
      sweep_cnt_d = sweep_cnt_q + 1'b1;
      if (&sweep_cnt_q) begin  // SWEEP_ROWS is a power of 2
        sweep_d = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= 1'b1;
      sweep_cnt_q <= {SWEEP_W{1'b0}};
    end else begin
      sweep_q     <= sweep_d;
      sweep_cnt_q <= sweep_cnt_d;
    end
  end

  assign busy_o = sweep_q;

  // -------------------------------------------------------------------------
  // Storage
  // -------------------------------------------------------------------------
  generate
    if (USE_RF) begin : g_rf
      ehn_sf_store_rf #(
        .SETS (SETS),
        .ROW_W(ROW_W)
      ) u_rf (
        .clk         (clk),
        .rst_n       (rst_n),
        .sweep_i     (sweep_q),
        .sweep_addr_i(sweep_cnt_q),
        .empty_row_i (empty_row_i),
        .rd_valid_i  (rd_valid_i),
        .rd_set_i    (rd_set_i),
        .rd_row_o    (rd_row_o),
        .wr_valid_i  (wr_valid_i),
        .wr_set_i    (wr_set_i),
        .wr_row_i    (wr_row_i)
      );

      assign full_o = 1'b0;
    end else begin : g_bank
      ehn_sf_store_bank #(
        .SETS    (SETS),
        .BANKS   (N_BANKS),
        .ROW_W   (ROW_W),
        .WB_DEPTH(WB_DEPTH)
      ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .sweep_i     (sweep_q),
        .sweep_addr_i(sweep_cnt_q),
        .empty_row_i (empty_row_i),
        .rd_valid_i  (rd_valid_i),
        .rd_set_i    (rd_set_i),
        .rd_row_o    (rd_row_o),
        .wr_valid_i  (wr_valid_i),
        .wr_set_i    (wr_set_i),
        .wr_row_i    (wr_row_i),
        .full_o      (full_o)
      );
    end
  endgenerate

endmodule
