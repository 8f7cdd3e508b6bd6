// ehn_sf_store: banked set-row storage of the snoop filter, with write buffer and reset sweep.
// Sets are spread over BANKS one-port RAMs (ehn_ram_1p) by their low BANK_W bits; a bank holds
// SETS/BANKS rows. Read: rd_valid_i reads the row of rd_set_i; rd_row_o has it in the next
// cycle, with the write buffer's pending row for that set in its place when there is one.
// Write: wr_valid_i writes the whole row wr_row_i of wr_set_i; it is always taken. A write
// goes to its bank in the same cycle unless that bank is read; then it waits in the write
// buffer (WB_DEPTH rows, at most one per set: a newer write of a set replaces the buffered
// one, and a direct write drops it). Buffered rows drain, one per bank and cycle, into banks
// that are neither read nor written directly; the direct write has priority.
// full_o: every buffer entry is in use. The caller issues no read while full_o is high, so
// that a write that meets a read always finds a free entry.
// Reset sweep: after reset every row of every bank is written with empty_row_i, all banks in
// parallel, one row per cycle: SETS/BANKS cycles with busy_o high; no read or write then.
// Latency: read data one cycle after the read. Handshakes: none (the caller holds the rules).

module ehn_sf_store #(
  parameter SETS     = 2048,  // sets, power of 2, at least 2*BANKS
  parameter BANKS    = 8,     // RAM banks, power of 2
  parameter ROW_W    = 741,   // bits of one stored row
  parameter WB_DEPTH = 4      // write-buffer entries, at least 1
) (
  input  wire                    clk,
  input  wire                    rst_n,
  // Reset sweep
  input  wire [       ROW_W-1:0] empty_row_i,  // row written into every set after reset
  output wire                    busy_o,       // sweep in progress
  // Read: request (lookup stage L0) and data (stage L1)
  input  wire                    rd_valid_i,
  input  wire [$clog2(SETS)-1:0] rd_set_i,
  output reg  [       ROW_W-1:0] rd_row_o,     // row of the set read in the previous cycle
  // Write (update stage W)
  input  wire                    wr_valid_i,
  input  wire [$clog2(SETS)-1:0] wr_set_i,
  input  wire [       ROW_W-1:0] wr_row_i,
  output wire                    full_o        // write buffer full: issue no read
);

  localparam SET_W = $clog2(SETS);
  localparam BANK_W = $clog2(BANKS);
  localparam DEPTH = SETS >> BANK_W;  // rows per bank
  localparam ADDR_W = SET_W - BANK_W;

  generate
    if (BANKS < 2 || (1 << BANK_W) != BANKS) begin : g_bad_banks
      $error("ehn_sf_store: BANKS must be a power of 2, at least 2");
    end
    if ((1 << SET_W) != SETS || DEPTH < 2) begin : g_bad_sets
      $error("ehn_sf_store: SETS must be a power of 2, at least 2*BANKS");
    end
    if (WB_DEPTH < 1) begin : g_bad_wb
      $error("ehn_sf_store: WB_DEPTH must be at least 1");
    end
  endgenerate

  integer              ent_i;
  integer              oth_i;
  integer              bnk_i;

  // -------------------------------------------------------------------------
  // Reset sweep
  // -------------------------------------------------------------------------
  reg                  sweep_q;
  reg                  sweep_d;
  reg     [ADDR_W-1:0] sweep_cnt_q;
  reg     [ADDR_W-1:0] sweep_cnt_d;

  always @* begin
    sweep_d     = sweep_q;
    sweep_cnt_d = sweep_cnt_q;
    if (sweep_q) begin
      sweep_cnt_d = sweep_cnt_q + 1'b1;
      if (&sweep_cnt_q) begin
        sweep_d = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= 1'b1;
      sweep_cnt_q <= {ADDR_W{1'b0}};
    end else begin
      sweep_q     <= sweep_d;
      sweep_cnt_q <= sweep_cnt_d;
    end
  end

  assign busy_o = sweep_q;

  // -------------------------------------------------------------------------
  // Bank use in this cycle: the read, then the direct write, then buffered rows
  // -------------------------------------------------------------------------
  wire [        BANK_W-1:0] rd_bank = rd_set_i[BANK_W-1:0];
  wire [        ADDR_W-1:0] rd_addr = rd_set_i[SET_W-1:BANK_W];
  wire [        BANK_W-1:0] wr_bank = wr_set_i[BANK_W-1:0];
  wire [        ADDR_W-1:0] wr_addr = wr_set_i[SET_W-1:BANK_W];
  wire [         BANKS-1:0] wr_bank_oh = {{(BANKS - 1) {1'b0}}, 1'b1} << wr_bank;
  wire [         BANKS-1:0] bank_rd = {{(BANKS - 1) {1'b0}}, rd_valid_i} << rd_bank;
  wire                      wr_direct = wr_valid_i && !(|(bank_rd & wr_bank_oh));
  wire                      wr_push = wr_valid_i && !wr_direct;
  wire [         BANKS-1:0] bank_wd = wr_bank_oh & {BANKS{wr_direct}};

  // Write buffer state
  reg  [      WB_DEPTH-1:0] wb_valid_q;
  reg  [      WB_DEPTH-1:0] wb_valid_d;
  reg  [WB_DEPTH*SET_W-1:0] wb_set_q;
  reg  [WB_DEPTH*ROW_W-1:0] wb_row_q;

  // An entry may drain when its bank is neither read nor written directly; of the entries of
  // one bank the lowest-numbered eligible one drains.
  reg  [WB_DEPTH*BANKS-1:0] wb_bank_oh;
  reg  [      WB_DEPTH-1:0] wb_elig;
  reg  [      WB_DEPTH-1:0] wb_drain;

  always @* begin
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      wb_bank_oh[ent_i*BANKS +: BANKS] = {{(BANKS - 1) {1'b0}}, 1'b1}
                                         << wb_set_q[ent_i*SET_W +: BANK_W];
      wb_elig[ent_i] = wb_valid_q[ent_i]
                     && !(|(wb_bank_oh[ent_i*BANKS +: BANKS] & (bank_rd | bank_wd)));
    end
  end

  always @* begin
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      wb_drain[ent_i] = wb_elig[ent_i];
      for (oth_i = 0; oth_i < ent_i; oth_i = oth_i + 1) begin
        if (wb_elig[oth_i] && (wb_set_q[oth_i*SET_W +: BANK_W]
                               == wb_set_q[ent_i*SET_W +: BANK_W])) begin
          wb_drain[ent_i] = 1'b0;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // RAM banks
  // -------------------------------------------------------------------------
  reg [       BANKS-1:0] bank_en;
  reg [       BANKS-1:0] bank_we;
  reg [BANKS*ADDR_W-1:0] bank_addr;
  reg [ BANKS*ROW_W-1:0] bank_wdata;
  reg [      ADDR_W-1:0] bank_wb_addr;
  reg [       ROW_W-1:0] bank_wb_row;
  reg                    bank_wb_any;

  always @* begin
    for (bnk_i = 0; bnk_i < BANKS; bnk_i = bnk_i + 1) begin
      // Buffered row draining into this bank (at most one).
      bank_wb_addr = {ADDR_W{1'b0}};
      bank_wb_row  = {ROW_W{1'b0}};
      bank_wb_any  = 1'b0;
      for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
        if (wb_drain[ent_i] && wb_bank_oh[ent_i*BANKS+bnk_i]) begin
          bank_wb_addr = bank_wb_addr | wb_set_q[ent_i*SET_W+BANK_W+:ADDR_W];
          bank_wb_row  = bank_wb_row | wb_row_q[ent_i*ROW_W+:ROW_W];
          bank_wb_any  = 1'b1;
        end
      end
      bank_en[bnk_i] = sweep_q || bank_rd[bnk_i] || bank_wd[bnk_i] || bank_wb_any;
      bank_we[bnk_i] = sweep_q || !bank_rd[bnk_i];
      if (sweep_q) begin
        bank_addr[bnk_i*ADDR_W+:ADDR_W] = sweep_cnt_q;
        bank_wdata[bnk_i*ROW_W+:ROW_W]  = empty_row_i;
      end else if (bank_rd[bnk_i]) begin
        bank_addr[bnk_i*ADDR_W+:ADDR_W] = rd_addr;
        bank_wdata[bnk_i*ROW_W+:ROW_W]  = wr_row_i;
      end else if (bank_wd[bnk_i]) begin
        bank_addr[bnk_i*ADDR_W+:ADDR_W] = wr_addr;
        bank_wdata[bnk_i*ROW_W+:ROW_W]  = wr_row_i;
      end else begin
        bank_addr[bnk_i*ADDR_W+:ADDR_W] = bank_wb_addr;
        bank_wdata[bnk_i*ROW_W+:ROW_W]  = bank_wb_row;
      end
    end
  end

  wire [BANKS*ROW_W-1:0] bank_rdata;

  genvar bank_g;
  generate
    for (bank_g = 0; bank_g < BANKS; bank_g = bank_g + 1) begin : g_bank
      ehn_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(ROW_W)
      ) u_ram (
        .clk    (clk),
        .en_i   (bank_en[bank_g]),
        .we_i   (bank_we[bank_g]),
        .addr_i (bank_addr[bank_g*ADDR_W+:ADDR_W]),
        .wdata_i(bank_wdata[bank_g*ROW_W+:ROW_W]),
        .rdata_o(bank_rdata[bank_g*ROW_W+:ROW_W])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Write buffer next state
  // -------------------------------------------------------------------------
  // At most one valid entry per set: a write of a buffered set replaces the entry when it is
  // buffered itself, and empties it when it goes straight to the bank (the buffered row is
  // older). Such an entry shares the write's bank, so it is never draining in that cycle.
  reg  [WB_DEPTH-1:0] wb_match;
  wire [WB_DEPTH-1:0] wb_free_oh;
  reg  [WB_DEPTH-1:0] wb_load;

  always @* begin
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      wb_match[ent_i] = wb_valid_q[ent_i] && (wb_set_q[ent_i*SET_W+:SET_W] == wr_set_i);
    end
  end

  // Lowest free entry; one exists whenever a write is pushed (no read while full).
  // The prefix OR output of the lowest-bit cell is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WB_DEPTH-1:0] wb_free_above;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_first_one #(
    .N(WB_DEPTH)
  ) u_free (
    .vec_i  (~wb_valid_q),
    .first_o(wb_free_oh),
    .above_o(wb_free_above)
  );

  always @* begin
    wb_load = {WB_DEPTH{1'b0}};
    if (wr_push) begin
      wb_load = (|wb_match) ? wb_match : wb_free_oh;
    end
  end

  always @* begin
    wb_valid_d = (wb_valid_q & ~wb_drain & ~(wb_match &{WB_DEPTH{wr_direct}})) | wb_load;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= {WB_DEPTH{1'b0}};
    end else begin
      wb_valid_q <= wb_valid_d;
    end
  end

  always @(posedge clk) begin
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      if (wb_load[ent_i]) begin
        wb_set_q[ent_i*SET_W+:SET_W] <= wr_set_i;
        wb_row_q[ent_i*ROW_W+:ROW_W] <= wr_row_i;
      end
    end
  end

  assign full_o = &wb_valid_q;

  // -------------------------------------------------------------------------
  // Read data: the bank's row, or the buffered row of the same set (newer than the bank)
  // -------------------------------------------------------------------------
  reg [  BANK_W-1:0] rd_bank_q;
  reg [   SET_W-1:0] rd_set_q;
  reg [WB_DEPTH-1:0] rd_wb_hit;

  always @(posedge clk) begin
    if (rd_valid_i) begin
      rd_bank_q <= rd_bank;
      rd_set_q  <= rd_set_i;
    end
  end

  always @* begin
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      rd_wb_hit[ent_i] = wb_valid_q[ent_i] && (wb_set_q[ent_i*SET_W+:SET_W] == rd_set_q);
    end
  end

  always @* begin
    rd_row_o = {ROW_W{1'b0}};
    for (bnk_i = 0; bnk_i < BANKS; bnk_i = bnk_i + 1) begin
      if (!(|rd_wb_hit) && (rd_bank_q == bnk_i[BANK_W-1:0])) begin
        rd_row_o = rd_row_o | bank_rdata[bnk_i*ROW_W+:ROW_W];
      end
    end
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      if (rd_wb_hit[ent_i]) begin
        rd_row_o = rd_row_o | wb_row_q[ent_i*ROW_W+:ROW_W];
      end
    end
  end

endmodule
