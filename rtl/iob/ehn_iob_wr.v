// ehn_iob_wr: write side of one I/O port. Each line piece from the AW splitter becomes the
// piece in assembly (as its burst's first piece it also takes a row of the ordering table
// ehn_iob_ord); a piece of a burst answered without an error also takes a write slot. W beats
// are framed by the pieces' beat counts and merged by strobe, within the beat's byte lanes,
// into the line register (512 data bits, 64 byte enables). With the piece's last beat the
// merged line is written into the slot's row of the write-line RAM and a PutV (txnid {1, slot})
// is queued, so a PutV leaves only with its data complete. COMP or ERR for the slot frees it and
// counts down its row; a row whose pieces are all issued and answered may send its B (ERR, a
// WLAST disagreement or a refused burst make BRESP SLVERR or the decoder's answer). The B
// sender takes, round-robin, a row that is its ID's oldest. The memory interface reads a slot
// through rd_* (data one cycle later).
// Latency: W beat completing a piece in cycle t: RAM written and PutV queued in t,
// req_valid_o from t+1. COMP of a burst's last piece in cycle c: B in the B register in c+2.
// Handshakes: valid/ready on pieces, W, requests and B; cmp_* and rd_* are never stalled.
// pc_ready_o depends on pc_first_i and pc_resp_i; wready_o on the piece in assembly only.

module ehn_iob_wr (
  clk,
  rst_n,
  // Line pieces from the AW splitter
  pc_valid_i,
  pc_ready_o,
  pc_id_i,
  pc_line_i,
  pc_off_i,
  pc_size_i,
  pc_beats_i,
  pc_first_i,
  pc_last_i,
  pc_resp_i,
  // AXI4 write data channel
  wdata_i,
  wstrb_i,
  wlast_i,
  wvalid_i,
  wready_o,
  // PutV requests
  req_valid_o,
  req_ready_i,
  req_txnid_o,
  req_line_o,
  req_full_o,
  // COMP and ERR answers (tracker)
  cmp_valid_i,
  cmp_err_i,
  cmp_txnid_i,
  // Write-data read port (memory interface)
  rd_valid_i,
  rd_txnid_i,
  rd_data_o,
  rd_be_o,
  fl_txnid_i,
  fl_full_o,
  // AXI4 write response channel
  bid_o,
  bresp_o,
  bvalid_o,
  bready_i,
  // Fault event: WLAST disagreement
  flt_wlast_o,
  flt_stray_o
);

  parameter IOP_DATA_W = 128;  // AXI data width, 64 or 128
  parameter IOP_ID_W = 4;  // AXI ID width, 1 to 8
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter WR_SLOTS = 16;  // write slots, power of 2 from 2 to 32
  parameter WR_BURSTS = 16;  // outstanding write bursts, power of 2 from 2 to 32

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam LOFF_W = EHN_LINE_OFF_W;
  localparam BEATS_W = AXI_LEN_W + 1;
  localparam STRB_W = IOP_DATA_W / 8;
  localparam SLOT_W = $clog2(WR_SLOTS);
  localparam N_CHUNK = EHN_LINE_BYTES / STRB_W;  // AXI beats per line
  localparam CH_LO = $clog2(STRB_W);  // lowest line-offset bit of the chunk index
  localparam CH_W = LOFF_W - CH_LO;
  localparam CNT_W = 7;  // PutVs of one burst, up to 65
  localparam RAM_W = EHN_LINE_W + EHN_LINE_BE_W;

  input wire clk;
  input wire rst_n;
  input wire pc_valid_i;
  output wire pc_ready_o;
  input wire [IOP_ID_W-1:0] pc_id_i;
  input wire [LINE_W-1:0] pc_line_i;
  input wire [LOFF_W-1:0] pc_off_i;
  input wire [AXI_SIZE_W-1:0] pc_size_i;
  input wire [BEATS_W-1:0] pc_beats_i;
  input wire pc_first_i;
  input wire pc_last_i;
  input wire [AXI_RESP_W-1:0] pc_resp_i;
  input wire [IOP_DATA_W-1:0] wdata_i;
  input wire [STRB_W-1:0] wstrb_i;
  input wire wlast_i;
  input wire wvalid_i;
  output wire wready_o;
  output wire req_valid_o;
  input wire req_ready_i;
  output wire [CCP_TXN_W-1:0] req_txnid_o;  // {1, slot}
  output wire [LINE_W-1:0] req_line_o;
  output wire req_full_o;  // all 64 byte enables set
  input wire cmp_valid_i;  // COMP or ERR for the PutV of slot cmp_txnid_i
  input wire cmp_err_i;  // ERR
  input wire [CCP_TXN_W-1:0] cmp_txnid_i;
  input wire rd_valid_i;
  input wire [CCP_TXN_W-1:0] rd_txnid_i;
  input wire [CCP_TXN_W-1:0] fl_txnid_i;  // full-line lookup: a PutV txnid of this port
  output wire fl_full_o;  // its PutV is outstanding and writes all 64 bytes
  output wire [EHN_LINE_W-1:0] rd_data_o;
  output wire [EHN_LINE_BE_W-1:0] rd_be_o;
  output wire [IOP_ID_W-1:0] bid_o;
  output wire [AXI_RESP_W-1:0] bresp_o;
  output wire bvalid_o;
  input wire bready_i;
  output wire flt_wlast_o;
  output wire flt_stray_o;  // registered pulse: COMP or ERR for a slot without a PutV

  generate
    if (WR_SLOTS < 2 || WR_SLOTS > 32 || (WR_SLOTS & (WR_SLOTS - 1)) != 0) begin : g_bad_slots
      $error("ehn_iob_wr: WR_SLOTS must be a power of 2 from 2 to 32");
    end
    if (WR_BURSTS < 2 || WR_BURSTS > 32 || (WR_BURSTS & (WR_BURSTS - 1)) != 0) begin : g_bad_b
      $error("ehn_iob_wr: WR_BURSTS must be a power of 2 from 2 to 32");
    end
    if (IOP_DATA_W != 64 && IOP_DATA_W != 128) begin : g_bad_data_w
      $error("ehn_iob_wr: IOP_DATA_W must be 64 or 128");
    end
  endgenerate

  integer                  i;
  integer                  j;

  // -------------------------------------------------------------------------
  // Piece intake: slot and row allocation, the piece in assembly
  // -------------------------------------------------------------------------
  reg     [  WR_SLOTS-1:0] wr_busy_q;
  reg     [  WR_SLOTS-1:0] wr_busy_d;
  reg     [  WR_SLOTS-1:0] wr_free_oh_q;
  reg                      wr_free_ok_q;
  wire    [  WR_SLOTS-1:0] wr_free_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  WR_SLOTS-1:0] wr_free_above;  // only the lowest empty slot is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    SLOT_W-1:0] wr_free_first_idx;
  reg     [    SLOT_W-1:0] wr_free_idx_q;  // index of wr_free_oh_q
  wire    [    SLOT_W-1:0] wr_free_idx;
  wire                     wr_pc_err;
  wire                     wr_take;
  wire                     wr_ord_ready;
  wire    [ WR_BURSTS-1:0] wr_ord_row;
  reg     [ WR_BURSTS-1:0] wr_cur_row_q;
  wire    [ WR_BURSTS-1:0] wr_row;
  wire    [  WR_SLOTS-1:0] wr_cmp_free;  // slot answered this cycle
  // Piece in assembly
  reg                      asm_busy_q;
  reg                      asm_err_q;  // refused burst: beats are taken and dropped
  reg     [    SLOT_W-1:0] asm_idx_q;
  reg     [ WR_BURSTS-1:0] asm_row_q;
  reg     [    LINE_W-1:0] asm_line_q;
  reg     [    LOFF_W-1:0] asm_off_q;
  reg     [AXI_SIZE_W-1:0] asm_size_q;
  reg     [   BEATS_W-1:0] asm_left_q;
  reg                      asm_plast_q;
  wire                     asm_beat;  // W beat taken
  wire                     asm_finish;  // the piece's last beat taken
  wire                     wr_rq_in_ready;

  assign wr_pc_err = pc_resp_i != AXI_RESP_OKAY;
  assign asm_finish = asm_beat && (asm_left_q == {{(BEATS_W - 1) {1'b0}}, 1'b1});
  // A new piece enters when the assembler is empty or finishing (no gap on W).
  assign pc_ready_o = (!asm_busy_q || asm_finish) && (wr_pc_err || wr_free_ok_q) &&
      (!pc_first_i || wr_ord_ready);
  assign wr_take = pc_valid_i && pc_ready_o;
  assign wr_row = pc_first_i ? wr_ord_row : wr_cur_row_q;

  // The index is encoded before the register, from the first-one output (one-hot or zero
  // by construction), and registered beside the one-hot.
  ehn_onehot_enc #(
    .N(WR_SLOTS)
  ) u_free_enc (
    .onehot_i(wr_free_first),
    .idx_o   (wr_free_first_idx)
  );

  assign wr_free_idx = wr_free_idx_q;

  always @* begin
    wr_busy_d = (wr_busy_q | (wr_free_oh_q & {WR_SLOTS{wr_take && !wr_pc_err}})) & ~wr_cmp_free;
  end

  ehn_first_one #(
    .N(WR_SLOTS)
  ) u_free (
    .vec_i  (~wr_busy_d),
    .first_o(wr_free_first),
    .above_o(wr_free_above)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q     <= {WR_SLOTS{1'b0}};
      wr_free_oh_q  <= {WR_SLOTS{1'b0}};
      wr_free_idx_q <= {SLOT_W{1'b0}};
      wr_free_ok_q  <= 1'b0;
      wr_cur_row_q  <= {WR_BURSTS{1'b0}};
      asm_busy_q    <= 1'b0;
    end else begin
      wr_busy_q     <= wr_busy_d;
      wr_free_oh_q  <= wr_free_first;
      wr_free_idx_q <= wr_free_first_idx;
      wr_free_ok_q  <= |wr_free_first;
      if (wr_take) begin
        wr_cur_row_q <= wr_row;
      end
      if (wr_take) begin
        asm_busy_q <= 1'b1;
      end else if (asm_finish) begin
        asm_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_take) begin
      asm_err_q   <= wr_pc_err;
      asm_idx_q   <= wr_free_idx;
      asm_row_q   <= wr_row;
      asm_line_q  <= pc_line_i;
      asm_off_q   <= pc_off_i;
      asm_size_q  <= pc_size_i;
      asm_left_q  <= pc_beats_i;
      asm_plast_q <= pc_last_i;
    end else if (asm_beat) begin
      asm_off_q  <= (asm_off_q & ({LOFF_W{1'b1}} << asm_size_q)) +
          ({{(LOFF_W - 1) {1'b0}}, 1'b1} << asm_size_q);
      asm_left_q <= asm_left_q - {{(BEATS_W - 1) {1'b0}}, 1'b1};
    end
  end

  // -------------------------------------------------------------------------
  // W beats: lanes, merge into the line register
  // -------------------------------------------------------------------------
  reg  [       STRB_W-1:0] asm_lanes;  // byte lanes of the beat's address range
  wire [        CH_LO-1:0] asm_lane_lo;
  wire [          CH_LO:0] asm_lane_end;  // first lane past the beat
  reg  [      N_CHUNK-1:0] asm_chunk;
  reg  [   EHN_LINE_W-1:0] asm_data_q;
  reg  [EHN_LINE_BE_W-1:0] asm_be_q;
  reg  [   EHN_LINE_W-1:0] asm_data_new;
  reg  [EHN_LINE_BE_W-1:0] asm_be_new;
  wire                     asm_wlast_exp;
  reg                      wr_flt_wlast_q;

  // The PutV queue must have room for the piece's request when its last beat is taken.
  assign wready_o      = asm_busy_q && (asm_err_q || !(asm_left_q == {{(BEATS_W - 1) {1'b0}},
                                                                        1'b1}) || wr_rq_in_ready);
  assign asm_beat = wvalid_i && wready_o;
  assign asm_wlast_exp = asm_plast_q && (asm_left_q == {{(BEATS_W - 1) {1'b0}}, 1'b1});
  assign asm_lane_lo = asm_off_q[CH_LO-1:0];
  assign asm_lane_end  = {1'b0, asm_off_q[CH_LO-1:0] & ({CH_LO{1'b1}} << asm_size_q)} +
      ({{CH_LO{1'b0}}, 1'b1} << asm_size_q);

  always @* begin
    for (i = 0; i < STRB_W; i = i + 1) begin
      asm_lanes[i] = (i[CH_LO:0] >= {1'b0, asm_lane_lo}) && (i[CH_LO:0] < asm_lane_end);
    end
    for (i = 0; i < N_CHUNK; i = i + 1) begin
      asm_chunk[i] = asm_off_q[LOFF_W-1:CH_LO] == i[CH_W-1:0];
    end
  end

  // The line register starts empty with each piece; bytes of the beat's chunk and lanes whose
  // strobe is set take the beat's data.
  always @* begin
    for (i = 0; i < N_CHUNK; i = i + 1) begin
      for (j = 0; j < STRB_W; j = j + 1) begin
        if (asm_chunk[i] && asm_lanes[j] && wstrb_i[j]) begin
          asm_data_new[(i*STRB_W+j)*8+:8] = wdata_i[j*8+:8];
          asm_be_new[i*STRB_W+j]          = 1'b1;
        end else begin
          asm_data_new[(i*STRB_W+j)*8+:8] = asm_data_q[(i*STRB_W+j)*8+:8];
          asm_be_new[i*STRB_W+j]          = asm_be_q[i*STRB_W+j];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_be_q       <= {EHN_LINE_BE_W{1'b0}};
      wr_flt_wlast_q <= 1'b0;
    end else begin
      if (wr_take) begin
        asm_be_q <= {EHN_LINE_BE_W{1'b0}};
      end else if (asm_beat) begin
        asm_be_q <= asm_be_new;
      end
      wr_flt_wlast_q <= asm_beat && (wlast_i != asm_wlast_exp);
    end
  end

  always @(posedge clk) begin
    if (asm_beat) begin
      asm_data_q <= asm_data_new;
    end
  end

  assign flt_wlast_o = wr_flt_wlast_q;

  // -------------------------------------------------------------------------
  // Write-line RAM and PutV queue
  // -------------------------------------------------------------------------
  wire             wr_put;  // a complete line written now
  wire [RAM_W-1:0] wr_ram_q;

  assign wr_put = asm_finish && !asm_err_q;

  // The RAM wrapper maps an array above 4,096 bits to macros of at least 32 rows, so a shallow
  // buffer is cut in width into tiles of at most 4,096 bits (flop arrays inside the wrapper).
  localparam TILE_W = (WR_SLOTS >= 32) ? RAM_W : 4096 / WR_SLOTS;
  localparam N_TILE = (RAM_W + TILE_W - 1) / TILE_W;

  wire [RAM_W-1:0] wr_ram_d;

  assign wr_ram_d = {asm_be_new, asm_data_new};

  genvar t;
  generate
    for (t = 0; t < N_TILE; t = t + 1) begin : g_tile
      localparam W_T = (RAM_W - t * TILE_W < TILE_W) ? RAM_W - t * TILE_W : TILE_W;

      ehn_ram_2p #(
        .DEPTH(WR_SLOTS),
        .WIDTH(W_T)
      ) u_ram (
        .clk      (clk),
        .rd_en_i  (rd_valid_i),
        .rd_addr_i(rd_txnid_i[SLOT_W-1:0]),
        .rd_data_o(wr_ram_q[t*TILE_W+:W_T]),
        .wr_en_i  (wr_put),
        .wr_addr_i(asm_idx_q),
        .wr_data_i(wr_ram_d[t*TILE_W+:W_T])
      );
    end
  endgenerate

  assign {rd_be_o, rd_data_o} = wr_ram_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] wr_rq_count;  // the queue's ready is used
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_fifo #(
    .WIDTH(SLOT_W + LINE_W + 1),
    .DEPTH(4)
  ) u_req_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (wr_put),
    .in_ready_o (wr_rq_in_ready),
    .in_data_i  ({asm_idx_q, asm_line_q, &asm_be_new}),
    .out_valid_o(req_valid_o),
    .out_ready_i(req_ready_i),
    .out_data_o ({req_txnid_o[SLOT_W-1:0], req_line_o, req_full_o}),
    .count_o    (wr_rq_count)
  );

  assign req_txnid_o[CCP_TXN_W-1] = 1'b1;
  generate
    if (CCP_TXN_W - 1 > SLOT_W) begin : g_txn_pad
      assign req_txnid_o[CCP_TXN_W-2:SLOT_W] = {(CCP_TXN_W - 1 - SLOT_W) {1'b0}};
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Slot rows and burst completion
  // -------------------------------------------------------------------------
  reg [WR_SLOTS*WR_BURSTS-1:0] sl_row_q;  // slot s at [s*WR_BURSTS +: WR_BURSTS]
  reg [WR_SLOTS-1:0] wr_cmp_oh;
  reg [WR_BURSTS-1:0] wr_cmp_row;
  reg [WR_BURSTS*CNT_W-1:0] rw_cnt_q;  // PutVs issued and not answered
  reg [WR_BURSTS*CNT_W-1:0] rw_cnt_d;
  reg [WR_BURSTS-1:0] rw_all_q;  // all pieces assembled
  reg [WR_BURSTS-1:0] rw_all_d;
  reg [WR_BURSTS-1:0] rw_bad_q;  // ERR or WLAST disagreement: SLVERR
  reg [WR_BURSTS-1:0] rw_bad_d;
  reg [WR_BURSTS*AXI_RESP_W-1:0] rw_resp_q;  // the decoder's answer
  reg [WR_BURSTS*IOP_ID_W-1:0] rw_id_q;
  wire [WR_BURSTS-1:0] wr_b_free;  // row whose B is taken into the B register

  // A slot's PutV is outstanding from the write of its line (the PutV queued) until its COMP
  // or ERR. An answer naming a slot without one, or a txnid that is not a write slot's, is
  // stray: it frees nothing, counts for no burst and is reported (flt_stray_o).
  reg [WR_SLOTS-1:0] wr_out_q;  // PutV outstanding
  reg [WR_SLOTS-1:0] wr_out_d;
  reg [WR_SLOTS-1:0] wr_cmp_name;  // slot named by the answer
  reg [WR_SLOTS-1:0] wr_asm_oh;  // slot of the piece in assembly
  reg wr_flt_stray_q;
  wire wr_cmp_ok;
  wire [SLOT_W-1:0] wr_cmp_slot;
  wire wr_cmp_hi_ok;  // txnid bits above the slot index (below bit 5) zero

  assign wr_cmp_slot  = cmp_txnid_i[SLOT_W-1:0];
  assign wr_cmp_hi_ok = !(|(cmp_txnid_i[CCP_TXN_W-2:0] >> SLOT_W));

  always @* begin
    for (i = 0; i < WR_SLOTS; i = i + 1) begin
      wr_cmp_name[i] = wr_cmp_slot == i[SLOT_W-1:0];
      wr_asm_oh[i]   = asm_idx_q == i[SLOT_W-1:0];
    end
  end

  assign wr_cmp_ok = cmp_valid_i && wr_cmp_hi_ok && |(wr_cmp_name & wr_out_q);

  always @* begin
    wr_out_d = (wr_out_q | ({WR_SLOTS{wr_put}} & wr_asm_oh)) & ~wr_cmp_oh;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_q       <= {WR_SLOTS{1'b0}};
      wr_flt_stray_q <= 1'b0;
    end else begin
      wr_out_q       <= wr_out_d;
      wr_flt_stray_q <= cmp_valid_i && !wr_cmp_ok;
    end
  end

  assign flt_stray_o = wr_flt_stray_q;

  // Full-line flag per slot, written with the line; read by the home's full-line lookup
  // (direct transfer, at the PutV's protocol action) while the slot's PutV is outstanding.
  reg  [WR_SLOTS-1:0] sl_full_q;
  reg  [WR_SLOTS-1:0] wr_fl_name;  // slot named by the lookup
  wire                wr_fl_hi_ok;

  always @(posedge clk) begin
    for (i = 0; i < WR_SLOTS; i = i + 1) begin
      if (wr_put && wr_asm_oh[i]) begin
        sl_full_q[i] <= &asm_be_new;
      end
    end
  end

  assign wr_fl_hi_ok = !(|(fl_txnid_i[CCP_TXN_W-2:0] >> SLOT_W));

  always @* begin
    for (i = 0; i < WR_SLOTS; i = i + 1) begin
      wr_fl_name[i] = fl_txnid_i[SLOT_W-1:0] == i[SLOT_W-1:0];
    end
  end

  assign fl_full_o = fl_txnid_i[CCP_TXN_W-1] && wr_fl_hi_ok && |(wr_fl_name & wr_out_q & sl_full_q);

  always @* begin
    wr_cmp_oh  = wr_cmp_name & {WR_SLOTS{wr_cmp_ok}};
    wr_cmp_row = {WR_BURSTS{1'b0}};
    for (i = 0; i < WR_SLOTS; i = i + 1) begin
      wr_cmp_row = wr_cmp_row | ({WR_BURSTS{wr_cmp_oh[i]}} & sl_row_q[i*WR_BURSTS+:WR_BURSTS]);
    end
  end

  assign wr_cmp_free = wr_cmp_oh;

  always @* begin
    for (i = 0; i < WR_BURSTS; i = i + 1) begin
      rw_cnt_d[i*CNT_W+:CNT_W] = rw_cnt_q[i*CNT_W+:CNT_W] +
          {{(CNT_W - 1) {1'b0}}, wr_put && asm_row_q[i]} -
          {{(CNT_W - 1) {1'b0}}, wr_cmp_row[i]};
      rw_all_d[i] = rw_all_q[i] || (asm_finish && asm_plast_q && asm_row_q[i]);
      rw_bad_d[i] = rw_bad_q[i] || (cmp_err_i && wr_cmp_row[i]) ||
          (asm_beat && asm_row_q[i] && (wlast_i != asm_wlast_exp));
      if (wr_take && pc_first_i && wr_row[i]) begin
        rw_cnt_d[i*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        rw_all_d[i]              = 1'b0;
        rw_bad_d[i]              = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_cnt_q <= {(WR_BURSTS * CNT_W) {1'b0}};
      rw_all_q <= {WR_BURSTS{1'b0}};
      rw_bad_q <= {WR_BURSTS{1'b0}};
    end else begin
      rw_cnt_q <= rw_cnt_d;
      rw_all_q <= rw_all_d;
      rw_bad_q <= rw_bad_d;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < WR_SLOTS; i = i + 1) begin
      if (wr_take && !wr_pc_err && wr_free_oh_q[i]) begin
        sl_row_q[i*WR_BURSTS+:WR_BURSTS] <= wr_row;
      end
    end
    for (i = 0; i < WR_BURSTS; i = i + 1) begin
      if (wr_take && pc_first_i && wr_row[i]) begin
        rw_id_q[i*IOP_ID_W+:IOP_ID_W]       <= pc_id_i;
        rw_resp_q[i*AXI_RESP_W+:AXI_RESP_W] <= pc_resp_i;
      end
    end
  end

  // -------------------------------------------------------------------------
  // B sender: ordering table, B register
  // -------------------------------------------------------------------------
  reg  [ WR_BURSTS-1:0] wr_ans_req;
  wire [ WR_BURSTS-1:0] wr_ans_gnt;
  reg                   b_valid_q;
  reg  [  IOP_ID_W-1:0] b_id_q;
  reg  [AXI_RESP_W-1:0] b_resp_q;
  reg  [  IOP_ID_W-1:0] b_gnt_id;
  reg  [AXI_RESP_W-1:0] b_gnt_resp;
  reg                   b_gnt_bad;
  wire                  b_load;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ WR_BURSTS-1:0] wr_ord_valid;  // the completion flags are kept here
  wire [ WR_BURSTS-1:0] wr_ord_head;  // applied inside the table
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (i = 0; i < WR_BURSTS; i = i + 1) begin
      wr_ans_req[i] = rw_all_q[i] && (rw_cnt_q[i*CNT_W+:CNT_W] == {CNT_W{1'b0}});
    end
  end

  ehn_iob_ord #(
    .IOP_ID_W(IOP_ID_W),
    .N_ROWS  (WR_BURSTS)
  ) u_ord (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid_i(wr_take && pc_first_i),
    .alloc_id_i   (pc_id_i),
    .alloc_ready_o(wr_ord_ready),
    .alloc_row_o  (wr_ord_row),
    .ans_req_i    (wr_ans_req),
    .ans_take_i   (b_load),
    .ans_gnt_o    (wr_ans_gnt),
    .free_i       (wr_b_free),
    .valid_o      (wr_ord_valid),
    .head_o       (wr_ord_head)
  );

  assign b_load    = (!b_valid_q || bready_i) && |wr_ans_gnt;
  assign wr_b_free = wr_ans_gnt & {WR_BURSTS{b_load}};

  always @* begin
    b_gnt_id   = {IOP_ID_W{1'b0}};
    b_gnt_resp = {AXI_RESP_W{1'b0}};
    b_gnt_bad  = 1'b0;
    for (i = 0; i < WR_BURSTS; i = i + 1) begin
      b_gnt_id = b_gnt_id | ({IOP_ID_W{wr_ans_gnt[i]}} & rw_id_q[i*IOP_ID_W+:IOP_ID_W]);
      b_gnt_resp = b_gnt_resp | ({AXI_RESP_W{wr_ans_gnt[i]}} & rw_resp_q[i*AXI_RESP_W+:AXI_RESP_W]);
      b_gnt_bad = b_gnt_bad | (wr_ans_gnt[i] && rw_bad_q[i]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (bready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  // A refused burst keeps the decoder's answer; a served one answers SLVERR when bad.
  always @(posedge clk) begin
    if (b_load) begin
      b_id_q   <= b_gnt_id;
      b_resp_q <= (b_gnt_resp == AXI_RESP_OKAY && b_gnt_bad) ? AXI_RESP_SLVERR : b_gnt_resp;
    end
  end

  assign bvalid_o = b_valid_q;
  assign bid_o    = b_id_q;
  assign bresp_o  = b_resp_q;

  // Slot bits of the txnids are used; bit 5 names the side and was decoded by the caller.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wr_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign wr_unused = ^{cmp_txnid_i, rd_txnid_i};

endmodule
