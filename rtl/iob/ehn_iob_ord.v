// ehn_iob_ord: per-ID ordering table of one side (read or write) of an I/O port. Each
// outstanding burst holds a row from its first piece until its response has left. At
// allocation the row records, as a bit vector, the valid rows with the same AXI ID (the bursts
// it must answer after); a row that leaves clears its column in every row. A row is an ID head
// (it may answer) when it is valid and its vector is zero. Among the ID heads whose side has
// the answer ready (ans_req_i), a round-robin arbiter (ehn_rr_arb) grants one; bursts of
// different IDs are so answered in any order and bursts of one ID in allocation order.
// The free row for the next allocation is the lowest empty row, chosen from the next-state
// valid vector and registered (alloc_ready_o and alloc_row_o are registers).
// Latency: a row allocated in cycle t is valid and, if an ID head, may be granted from t+1;
// a row freed in t is empty and clears its column from t+1. ans_gnt_o is combinational from
// ans_req_i and registers.
// Handshakes: alloc_valid_i is taken only while alloc_ready_o is high (the caller checks);
// ans_take_i acknowledges the current grant; free_i names valid rows only, and a row freed
// in the cycle of an allocation is left out of the new row's vector.

module ehn_iob_ord #(
  parameter IOP_ID_W = 4,  // AXI ID width, 1 to 8
  parameter N_ROWS   = 8   // outstanding bursts, power of 2 from 2 to 32
) (
  input  wire                clk,
  input  wire                rst_n,
  // Allocation of a row to a new burst
  input  wire                alloc_valid_i,
  input  wire [IOP_ID_W-1:0] alloc_id_i,
  output wire                alloc_ready_o,  // an empty row exists (registered)
  output wire [  N_ROWS-1:0] alloc_row_o,    // one-hot empty row to take (registered)
  // Answer choice
  input  wire [  N_ROWS-1:0] ans_req_i,      // the row's answer is ready at its side
  input  wire                ans_take_i,     // the granted answer is taken this cycle
  output wire [  N_ROWS-1:0] ans_gnt_o,      // one-hot granted row
  // Row release
  input  wire [  N_ROWS-1:0] free_i,         // rows whose response has left
  // State
  output wire [  N_ROWS-1:0] valid_o,        // rows in use
  output wire [  N_ROWS-1:0] head_o          // rows that are their ID's oldest
);

  generate
    if (IOP_ID_W < 1 || IOP_ID_W > 8) begin : g_bad_id_w
      $error("ehn_iob_ord: IOP_ID_W must be 1 to 8");
    end
    if (N_ROWS < 2 || N_ROWS > 32 || (N_ROWS & (N_ROWS - 1)) != 0) begin : g_bad_rows
      $error("ehn_iob_ord: N_ROWS must be a power of 2 from 2 to 32");
    end
  endgenerate

  localparam IDX_W = $clog2(N_ROWS);

  // -------------------------------------------------------------------------
  // Row valid, ID and dependency vectors
  // -------------------------------------------------------------------------
  reg     [         N_ROWS-1:0] ord_valid_q;
  reg     [         N_ROWS-1:0] ord_valid_d;
  reg     [N_ROWS*IOP_ID_W-1:0] ord_id_q;
  reg     [  N_ROWS*N_ROWS-1:0] ord_dep_q;  // row r at [r*N_ROWS +: N_ROWS]: rows r waits for
  reg     [  N_ROWS*N_ROWS-1:0] ord_dep_d;
  reg     [         N_ROWS-1:0] ord_same_id;  // valid rows with the allocated burst's ID
  wire    [         N_ROWS-1:0] ord_alloc;  // one-hot row written this cycle
  reg     [         N_ROWS-1:0] ord_head_d;
  reg     [         N_ROWS-1:0] ord_head_q;  // valid and no older row of the same ID
  integer                       ord_r;

  assign ord_alloc = alloc_row_o & {N_ROWS{alloc_valid_i}};

  always @* begin
    for (ord_r = 0; ord_r < N_ROWS; ord_r = ord_r + 1) begin
      ord_same_id[ord_r] = ord_valid_q[ord_r] && !free_i[ord_r] &&
          (ord_id_q[ord_r*IOP_ID_W +: IOP_ID_W] == alloc_id_i);
    end
  end

  always @* begin
    ord_valid_d = (ord_valid_q & ~free_i) | ord_alloc;
  end

  // A new row takes the same-ID vector; every row loses the columns of the rows freed now.
  always @* begin
    for (ord_r = 0; ord_r < N_ROWS; ord_r = ord_r + 1) begin
      ord_dep_d[ord_r*N_ROWS+:N_ROWS] = ord_dep_q[ord_r*N_ROWS+:N_ROWS] & ~free_i;
      if (ord_alloc[ord_r]) begin
        ord_dep_d[ord_r*N_ROWS+:N_ROWS] = ord_same_id;
      end
    end
  end

  // The head flags are registered from the next-state rows, so the answer choice starts
  // from a register and not from an N_ROWS-wide OR of each dependency vector.
  always @* begin
    for (ord_r = 0; ord_r < N_ROWS; ord_r = ord_r + 1) begin
      ord_head_d[ord_r] = ord_valid_d[ord_r] && !(|ord_dep_d[ord_r*N_ROWS+:N_ROWS]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_valid_q <= {N_ROWS{1'b0}};
      ord_dep_q   <= {(N_ROWS * N_ROWS) {1'b0}};
      ord_head_q  <= {N_ROWS{1'b0}};
    end else begin
      ord_valid_q <= ord_valid_d;
      ord_dep_q   <= ord_dep_d;
      ord_head_q  <= ord_head_d;
    end
  end

  // IDs are datapath: written with the row's allocation, read only while the row is valid.
  always @(posedge clk) begin
    for (ord_r = 0; ord_r < N_ROWS; ord_r = ord_r + 1) begin
      if (ord_alloc[ord_r]) begin
        ord_id_q[ord_r*IOP_ID_W+:IOP_ID_W] <= alloc_id_i;
      end
    end
  end

  assign valid_o = ord_valid_q;
  assign head_o  = ord_head_q;

  // -------------------------------------------------------------------------
  // Next empty row, registered
  // -------------------------------------------------------------------------
  wire [N_ROWS-1:0] ord_empty_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_ROWS-1:0] ord_empty_above;  // only the lowest empty row is used
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [N_ROWS-1:0] ord_free_row_q;
  reg               ord_free_ok_q;

  ehn_first_one #(
    .N(N_ROWS)
  ) u_empty (
    .vec_i  (~ord_valid_d),
    .first_o(ord_empty_first),
    .above_o(ord_empty_above)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_free_row_q <= {N_ROWS{1'b0}};
      ord_free_ok_q  <= 1'b0;
    end else begin
      ord_free_row_q <= ord_empty_first;
      ord_free_ok_q  <= |ord_empty_first;
    end
  end

  assign alloc_ready_o = ord_free_ok_q;
  assign alloc_row_o   = ord_free_row_q;

  // -------------------------------------------------------------------------
  // Answer choice among the ID heads
  // -------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] ord_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_rr_arb #(
    .N(N_ROWS)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (ans_req_i & ord_head_q),
    .take_i   (ans_take_i),
    .gnt_o    (ans_gnt_o),
    .gnt_idx_o(ord_gnt_idx)
  );

endmodule
