// ehn_sf_store_bank: snoop-filter row storage in BANKS one-port RAMs (ehn_ram_1p) with a
// write buffer, for ehn_sf_store. A set's bank is its low BANK_W bits; a bank holds
// SETS/BANKS rows.
// Read: rd_valid_i reads the row of rd_set_i; rd_row_o has it in the next cycle, with the
// write buffer's row of that set in its place when there is one.
// Write: wr_valid_i writes wr_row_i at wr_set_i, always taken: straight into its bank unless
// that bank is read in the same cycle; then into the write buffer (WB_DEPTH rows, at most one
// per set: a newer write of a set replaces the buffered row, a direct write drops it).
// Drain: one buffered row per cycle, the lowest-numbered entry whose bank is neither read nor
// written directly, through one shared select; every bank takes its write data from the
// update's row or from that one drained row. Two drain candidates are chosen from registers
// (the read set arrives late, from the lookup input); the read only picks between them.
// full_o: every buffer entry is in use; the caller issues no read while it is high, so that a
// write that meets a read always finds a free entry.
// Reset sweep: while sweep_i is high every bank writes empty_row_i at sweep_addr_i.
// Latency: read data one cycle after the read. Handshakes: none.

module ehn_sf_store_bank #(
  parameter SETS     = 2048,  // sets, power of 2, at least 2*BANKS
  parameter BANKS    = 8,     // one-port RAM banks, power of 2, at least 2
  parameter ROW_W    = 741,   // bits of one stored row
  parameter WB_DEPTH = 8      // write-buffer entries, at least 1
) (
  input  wire                                  clk,
  input  wire                                  rst_n,
  // Reset sweep (from ehn_sf_store)
  input  wire                                  sweep_i,
  input  wire [$clog2(SETS)-$clog2(BANKS)-1:0] sweep_addr_i,
  input  wire [                     ROW_W-1:0] empty_row_i,
  // Read
  input  wire                                  rd_valid_i,
  input  wire [              $clog2(SETS)-1:0] rd_set_i,
  output wire [                     ROW_W-1:0] rd_row_o,
  // Write
  input  wire                                  wr_valid_i,
  input  wire [              $clog2(SETS)-1:0] wr_set_i,
  input  wire [                     ROW_W-1:0] wr_row_i,
  output wire                                  full_o
);

  localparam SET_W = $clog2(SETS);
  localparam BANK_W = $clog2(BANKS);
  localparam DEPTH = SETS / BANKS;  // rows per bank
  localparam ADDR_W = SET_W - BANK_W;

  generate
    if (BANKS < 2 || (1 << BANK_W) != BANKS) begin : g_bad_banks
      $error("ehn_sf_store_bank: BANKS must be a power of 2, at least 2");
    end
    if ((1 << SET_W) != SETS || DEPTH < 2) begin : g_bad_sets
      $error("ehn_sf_store_bank: SETS must be a power of 2, at least 2*BANKS");
    end
    if (WB_DEPTH < 1) begin : g_bad_wb
      $error("ehn_sf_store_bank: WB_DEPTH must be at least 1");
    end
  endgenerate

  integer              ent_i;
  integer              bnk_i;

  // -------------------------------------------------------------------------
  // This cycle's read and update write, decoded per bank
  // -------------------------------------------------------------------------
  wire    [BANK_W-1:0] rd_bank = rd_set_i[BANK_W-1:0];
  wire    [ADDR_W-1:0] rd_addr = rd_set_i[SET_W-1:BANK_W];
  wire    [BANK_W-1:0] wr_bank = wr_set_i[BANK_W-1:0];
  wire    [ADDR_W-1:0] wr_addr = wr_set_i[SET_W-1:BANK_W];
  // The write meets the read of its bank: it goes to the write buffer.
  wire                 wr_push = wr_valid_i && rd_valid_i && (wr_bank == rd_bank);
  wire                 wr_direct = wr_valid_i && !wr_push;

  reg     [ BANKS-1:0] bank_rd;  // bank read in this cycle
  reg     [ BANKS-1:0] bank_wd;  // bank written with the update's row in this cycle

  always @* begin
    for (bnk_i = 0; bnk_i < BANKS; bnk_i = bnk_i + 1) begin
      bank_rd[bnk_i] = rd_valid_i && (rd_bank == bnk_i[BANK_W-1:0]);
      bank_wd[bnk_i] = wr_direct && (wr_bank == bnk_i[BANK_W-1:0]);
    end
  end

  // -------------------------------------------------------------------------
  // Write buffer and its drain
  // -------------------------------------------------------------------------
  reg [      WB_DEPTH-1:0] wb_valid_q;
  reg [      WB_DEPTH-1:0] wb_valid_d;
  reg [WB_DEPTH*SET_W-1:0] wb_set_q;
  reg [WB_DEPTH*ROW_W-1:0] wb_row_q;

  // Each entry's bank, one-hot, and the update write's bank (from registers only).
  reg [WB_DEPTH*BANKS-1:0] wb_bank_oh;
  reg [         BANKS-1:0] wr_bank_oh;

  always @* begin
    for (bnk_i = 0; bnk_i < BANKS; bnk_i = bnk_i + 1) begin
      wr_bank_oh[bnk_i] = wr_valid_i && (wr_bank == bnk_i[BANK_W-1:0]);
      for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
        wb_bank_oh[ent_i*BANKS+bnk_i] = (wb_set_q[ent_i*SET_W+:BANK_W] == bnk_i[BANK_W-1:0]);
      end
    end
  end

  // Drain candidates. A: the lowest valid entry whose bank the update does not write. B: the
  // lowest such entry of a bank other than A's. A buffered update has the read's bank, so
  // excluding the update's bank here excludes nothing the read does not. The drained entry
  // is A unless A's bank is read, else B (never read then: its bank differs from A's): that
  // is the lowest valid entry whose bank is neither read nor written directly.
  reg  [WB_DEPTH-1:0] cand_a_elig;
  reg  [WB_DEPTH-1:0] cand_b_elig;
  wire [WB_DEPTH-1:0] cand_a_oh;
  wire [WB_DEPTH-1:0] cand_b_oh;
  reg  [   BANKS-1:0] cand_a_bank;
  reg  [   BANKS-1:0] cand_b_bank;

  always @* begin
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      cand_a_elig[ent_i] = wb_valid_q[ent_i] && !(|(wb_bank_oh[ent_i*BANKS+:BANKS] & wr_bank_oh));
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WB_DEPTH-1:0] cand_a_above;  // prefix OR outputs, not needed here
  wire [WB_DEPTH-1:0] cand_b_above;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_first_one #(
    .N(WB_DEPTH)
  ) u_cand_a (
    .vec_i  (cand_a_elig),
    .first_o(cand_a_oh),
    .above_o(cand_a_above)
  );

  always @* begin
    cand_a_bank = {BANKS{1'b0}};
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      cand_a_bank = cand_a_bank | (wb_bank_oh[ent_i*BANKS+:BANKS] & {BANKS{cand_a_oh[ent_i]}});
    end
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      cand_b_elig[ent_i] = cand_a_elig[ent_i] && !(|(wb_bank_oh[ent_i*BANKS+:BANKS] & cand_a_bank));
    end
  end

  ehn_first_one #(
    .N(WB_DEPTH)
  ) u_cand_b (
    .vec_i  (cand_b_elig),
    .first_o(cand_b_oh),
    .above_o(cand_b_above)
  );

  always @* begin
    cand_b_bank = {BANKS{1'b0}};
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      cand_b_bank = cand_b_bank | (wb_bank_oh[ent_i*BANKS+:BANKS] & {BANKS{cand_b_oh[ent_i]}});
    end
  end

  // The late pick: A's bank read or not.
  wire                cand_a_read = |(cand_a_bank & bank_rd);
  wire [WB_DEPTH-1:0] drain_oh = cand_a_read ? cand_b_oh : cand_a_oh;
  wire [   BANKS-1:0] bank_dr = cand_a_read ? cand_b_bank : cand_a_bank;  // drained-row bank

  // The shared drain select: the drained entry's row address and row. In the reset sweep the
  // buffer is empty and the drain row is the empty row.
  reg  [  ADDR_W-1:0] drain_addr;
  reg  [   ROW_W-1:0] drain_row;

  always @* begin
    drain_addr = {ADDR_W{1'b0}};
    drain_row  = empty_row_i & {ROW_W{sweep_i}};
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      drain_addr = drain_addr | (wb_set_q[ent_i*SET_W+BANK_W+:ADDR_W] & {ADDR_W{drain_oh[ent_i]}});
      drain_row  = drain_row | (wb_row_q[ent_i*ROW_W+:ROW_W] & {ROW_W{drain_oh[ent_i]}});
    end
  end

  // -------------------------------------------------------------------------
  // RAM banks. Per bank at most one of: sweep write, read, update write, drain write.
  // -------------------------------------------------------------------------
  reg [       BANKS-1:0] bank_en;
  reg [       BANKS-1:0] bank_we;
  reg [BANKS*ADDR_W-1:0] bank_addr;
  reg [ BANKS*ROW_W-1:0] bank_wdata;

  always @* begin
    for (bnk_i = 0; bnk_i < BANKS; bnk_i = bnk_i + 1) begin
      bank_en[bnk_i] = sweep_i || bank_rd[bnk_i] || bank_wd[bnk_i] || bank_dr[bnk_i];
      bank_we[bnk_i] = sweep_i || !bank_rd[bnk_i];
      bank_addr[bnk_i*ADDR_W+:ADDR_W] = (sweep_addr_i & {ADDR_W{sweep_i}})
                                      | (rd_addr & {ADDR_W{bank_rd[bnk_i]}})
                                      | (wr_addr & {ADDR_W{bank_wd[bnk_i]}})
                                      | (drain_addr & {ADDR_W{bank_dr[bnk_i]}});
      bank_wdata[bnk_i*ROW_W+:ROW_W] = bank_wd[bnk_i] ? wr_row_i : drain_row;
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
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WB_DEPTH-1:0] wb_free_above;  // prefix OR output, not needed here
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
    wb_valid_d = (wb_valid_q & ~drain_oh & ~(wb_match &{WB_DEPTH{wr_direct}})) | wb_load;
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
  reg [   BANKS-1:0] rd_bank_oh_q;
  reg [   SET_W-1:0] rd_set_q;
  reg [WB_DEPTH-1:0] rd_wb_hit;
  reg [   ROW_W-1:0] rd_bank_row;
  reg [   ROW_W-1:0] rd_wb_row;

  always @(posedge clk) begin
    if (rd_valid_i) begin
      rd_bank_oh_q <= bank_rd;
      rd_set_q     <= rd_set_i;
    end
  end

  always @* begin
    rd_bank_row = {ROW_W{1'b0}};
    for (bnk_i = 0; bnk_i < BANKS; bnk_i = bnk_i + 1) begin
      rd_bank_row = rd_bank_row | (bank_rdata[bnk_i*ROW_W+:ROW_W] & {ROW_W{rd_bank_oh_q[bnk_i]}});
    end
  end

  always @* begin
    rd_wb_row = {ROW_W{1'b0}};
    for (ent_i = 0; ent_i < WB_DEPTH; ent_i = ent_i + 1) begin
      rd_wb_hit[ent_i] = wb_valid_q[ent_i] && (wb_set_q[ent_i*SET_W+:SET_W] == rd_set_q);
      rd_wb_row        = rd_wb_row | (wb_row_q[ent_i*ROW_W+:ROW_W] & {ROW_W{rd_wb_hit[ent_i]}});
    end
  end

  assign rd_row_o = (|rd_wb_hit) ? rd_wb_row : rd_bank_row;

endmodule
