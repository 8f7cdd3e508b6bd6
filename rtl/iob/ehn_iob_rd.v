// ehn_iob_rd: read side of one I/O port. Each line piece from the AR splitter takes a read
// slot (and, as its burst's first piece, a row of the ordering table ehn_iob_ord) and, unless
// its burst is answered with an error, queues one GetV (txnid {0, slot}). The GetV line arrives
// on dat_* into the slot's rows of the read-line RAM ({slot, beat}, 256 bits); beat 1 marks the
// slot complete and sends a COMP_ACK event. A burst's pieces are linked in order (a next-slot
// index per slot, the head slot per row). The R sender takes, round-robin among the rows that
// are their ID's oldest and whose head piece is complete, one piece at a time and sends its
// beats from the RAM: stage A walks the beat addresses and reads the RAM, stage B selects the
// beat's chunk into a four-entry R queue (a beat is read only when the queue has room for it).
// The slot is freed with the piece's last beat read, the row with the burst's last beat.
// Latency: piece taken in cycle t: GetV on req_valid_o from t+1. dat beat 1 in cycle d:
// cack_valid_o in d+1, the slot complete from d+1, its row asking (registered) and granted in
// d+2, stage A d+3, stage B d+4, RVALID d+5.
// Handshakes: valid/ready on pieces, requests and R; dat_* and err_* are events (never
// stalled: every line has its slot). pc_ready_o depends on pc_first_i and pc_resp_i.

module ehn_iob_rd (
  clk,
  rst_n,
  // Line pieces from the AR splitter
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
  // GetV requests
  req_valid_o,
  req_ready_i,
  req_txnid_o,
  req_line_o,
  // GetV line data (direct transfer) and ERR answers (tracker)
  dat_valid_i,
  dat_txnid_i,
  dat_hid_i,
  dat_beat_i,
  dat_data_i,
  dat_poison_i,
  dat_err_i,
  err_valid_i,
  err_txnid_i,
  // COMP_ACK event
  cack_valid_o,
  cack_trk_o,
  // Stray line data or ERR (no GetV outstanding in the named slot)
  flt_stray_o,
  // AXI4 read data channel
  rid_o,
  rdata_o,
  rresp_o,
  rlast_o,
  rvalid_o,
  rready_i
);

  parameter IOP_DATA_W = 128;  // AXI data width, 64 or 128
  parameter IOP_ID_W = 4;  // AXI ID width, 1 to 8
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2 from 8 to 128
  parameter RD_SLOTS = 32;  // read slots, power of 2 from 4 to 32
  parameter RD_BURSTS = 32;  // outstanding read bursts, power of 2 from 2 to 32

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam LOFF_W = EHN_LINE_OFF_W;
  localparam BEATS_W = AXI_LEN_W + 1;
  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam SLOT_W = $clog2(RD_SLOTS);
  localparam N_CHUNK = EHN_BEAT_W / IOP_DATA_W;  // AXI beats per 256-bit RAM row
  localparam CH_LO = $clog2(IOP_DATA_W / 8);  // lowest line-offset bit of the chunk index
  localparam CH_W = LOFF_W - 1 - CH_LO;  // chunk index bits within a RAM row
  localparam RQ_DEPTH = 4;  // R queue
  localparam RQ_W = IOP_ID_W + IOP_DATA_W + AXI_RESP_W + 1;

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
  output wire req_valid_o;
  input wire req_ready_i;
  output wire [CCP_TXN_W-1:0] req_txnid_o;  // {0, slot}
  output wire [LINE_W-1:0] req_line_o;
  input wire dat_valid_i;
  input wire [CCP_TXN_W-1:0] dat_txnid_i;
  input wire [CCP_HID_W-1:0] dat_hid_i;
  input wire dat_beat_i;
  input wire [EHN_BEAT_W-1:0] dat_data_i;
  input wire dat_poison_i;
  input wire dat_err_i;
  input wire err_valid_i;  // RSPH_ERR for the GetV of slot err_txnid_i
  input wire [CCP_TXN_W-1:0] err_txnid_i;
  output wire cack_valid_o;
  output wire [TRK_W-1:0] cack_trk_o;
  output wire flt_stray_o;  // registered pulse
  output wire [IOP_ID_W-1:0] rid_o;
  output wire [IOP_DATA_W-1:0] rdata_o;
  output wire [AXI_RESP_W-1:0] rresp_o;
  output wire rlast_o;
  output wire rvalid_o;
  input wire rready_i;

  generate
    if (RD_SLOTS < 4 || RD_SLOTS > 32 || (RD_SLOTS & (RD_SLOTS - 1)) != 0) begin : g_bad_slots
      $error("ehn_iob_rd: RD_SLOTS must be a power of 2 from 4 to 32");
    end
    if (RD_BURSTS < 2 || RD_BURSTS > 32 || (RD_BURSTS & (RD_BURSTS - 1)) != 0) begin : g_bad_b
      $error("ehn_iob_rd: RD_BURSTS must be a power of 2 from 2 to 32");
    end
    if (IOP_DATA_W != 64 && IOP_DATA_W != 128) begin : g_bad_data_w
      $error("ehn_iob_rd: IOP_DATA_W must be 64 or 128");
    end
  endgenerate

  integer                 i;

  // -------------------------------------------------------------------------
  // Piece intake: slot and row allocation
  // -------------------------------------------------------------------------
  reg     [ RD_SLOTS-1:0] rd_busy_q;  // slot holds a piece
  reg     [ RD_SLOTS-1:0] rd_busy_d;
  reg     [ RD_SLOTS-1:0] rd_free_oh_q;  // lowest empty slot (registered)
  reg                     rd_free_ok_q;
  wire    [ RD_SLOTS-1:0] rd_free_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ RD_SLOTS-1:0] rd_free_above;  // only the lowest empty slot is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    rd_pc_err;
  wire                    rd_rq_in_ready;
  wire    [          2:0] rd_rq_count;  // not used: the queue's ready is
  reg     [RD_BURSTS-1:0] rw_head_ok_q;  // the row has a piece not yet sent
  reg     [RD_BURSTS-1:0] rw_head_ok_d;
  wire                    rd_take;
  wire    [ RD_SLOTS-1:0] rd_alloc_oh;
  wire    [   SLOT_W-1:0] rd_alloc_idx;
  wire    [   SLOT_W-1:0] rd_free_first_idx;
  reg     [   SLOT_W-1:0] rd_free_idx_q;  // index of rd_free_oh_q
  wire                    rd_ord_ready;
  wire    [RD_BURSTS-1:0] rd_ord_row;
  reg     [RD_BURSTS-1:0] rd_cur_row_q;  // row of the burst being split
  wire    [RD_BURSTS-1:0] rd_row;  // row of the piece taken now
  wire    [ RD_SLOTS-1:0] rd_snd_free;  // slot freed by the sender this cycle

  assign rd_pc_err = pc_resp_i != AXI_RESP_OKAY;
  assign pc_ready_o  = rd_free_ok_q && (!pc_first_i || rd_ord_ready) &&
      (rd_pc_err || rd_rq_in_ready);
  assign rd_take = pc_valid_i && pc_ready_o;
  assign rd_alloc_oh = rd_free_oh_q & {RD_SLOTS{rd_take}};
  assign rd_row = pc_first_i ? rd_ord_row : rd_cur_row_q;

  // The index is encoded before the register, from the first-one output (one-hot or zero
  // by construction), and registered beside the one-hot.
  ehn_onehot_enc #(
    .N(RD_SLOTS)
  ) u_alloc_enc (
    .onehot_i(rd_free_first),
    .idx_o   (rd_free_first_idx)
  );

  assign rd_alloc_idx = rd_free_idx_q;

  always @* begin
    rd_busy_d = (rd_busy_q | rd_alloc_oh) & ~rd_snd_free;
  end

  ehn_first_one #(
    .N(RD_SLOTS)
  ) u_free (
    .vec_i  (~rd_busy_d),
    .first_o(rd_free_first),
    .above_o(rd_free_above)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q     <= {RD_SLOTS{1'b0}};
      rd_free_oh_q  <= {RD_SLOTS{1'b0}};
      rd_free_idx_q <= {SLOT_W{1'b0}};
      rd_free_ok_q  <= 1'b0;
      rd_cur_row_q  <= {RD_BURSTS{1'b0}};
    end else begin
      rd_busy_q     <= rd_busy_d;
      rd_free_oh_q  <= rd_free_first;
      rd_free_idx_q <= rd_free_first_idx;
      rd_free_ok_q  <= |rd_free_first;
      if (rd_take) begin
        rd_cur_row_q <= rd_row;
      end
    end
  end

  // GetV request queue
  ehn_fifo #(
    .WIDTH(SLOT_W + LINE_W),
    .DEPTH(4)
  ) u_req_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rd_take && !rd_pc_err),
    .in_ready_o (rd_rq_in_ready),
    .in_data_i  ({rd_alloc_idx, pc_line_i}),
    .out_valid_o(req_valid_o),
    .out_ready_i(req_ready_i),
    .out_data_o ({req_txnid_o[SLOT_W-1:0], req_line_o}),
    .count_o    (rd_rq_count)
  );

  assign req_txnid_o[CCP_TXN_W-1:SLOT_W] = {(CCP_TXN_W - SLOT_W) {1'b0}};

  // -------------------------------------------------------------------------
  // Slot state: piece fields, next link, completion
  // -------------------------------------------------------------------------
  reg  [    RD_SLOTS*LOFF_W-1:0] sl_off_q;
  reg  [RD_SLOTS*AXI_SIZE_W-1:0] sl_size_q;
  reg  [   RD_SLOTS*BEATS_W-1:0] sl_beats_q;
  reg  [           RD_SLOTS-1:0] sl_plast_q;  // the burst's last piece
  reg  [RD_SLOTS*AXI_RESP_W-1:0] sl_resp_q;  // answer decided by the decoder
  reg  [    RD_SLOTS*SLOT_W-1:0] sl_next_q;  // next piece of the same burst
  reg  [           RD_SLOTS-1:0] sl_next_ok_q;
  reg  [           RD_SLOTS-1:0] sl_next_ok_d;
  reg  [           RD_SLOTS-1:0] sl_done_q;  // line complete (or no line expected)
  reg  [           RD_SLOTS-1:0] sl_done_d;
  reg  [           RD_SLOTS-1:0] sl_bad_q;  // poisoned or failed: SLVERR
  reg  [           RD_SLOTS-1:0] sl_bad_d;
  wire [             SLOT_W-1:0] rd_dat_slot;
  wire [             SLOT_W-1:0] rd_err_slot;
  reg  [           RD_SLOTS-1:0] rd_dat_oh;  // slot named by the line data
  reg  [           RD_SLOTS-1:0] rd_err_oh;  // slot named by the ERR
  wire [           RD_SLOTS-1:0] rd_wait;  // slot whose GetV line or ERR is still expected
  wire                           rd_dat_ok;  // line data for a slot that waits for it
  wire                           rd_err_ok;
  reg                            rd_flt_stray_q;
  wire                           rd_link;  // a later piece of the burst being split
  reg  [             SLOT_W-1:0] rd_tail;  // last slot of the current row

  assign rd_dat_slot = dat_txnid_i[SLOT_W-1:0];
  assign rd_err_slot = err_txnid_i[SLOT_W-1:0];

  // A slot waits from its piece's allocation (a piece that sends a GetV) until the line's
  // beat 1 or an ERR. Line data or an ERR that names another slot, or a txnid that is not a
  // read slot's, is stray: it changes no slot, writes no RAM row, sends no COMP_ACK and is
  // reported (flt_stray_o). The home sends none; the check guards the slots of other bursts.
  always @* begin
    for (i = 0; i < RD_SLOTS; i = i + 1) begin
      rd_dat_oh[i] = rd_dat_slot == i[SLOT_W-1:0];
      rd_err_oh[i] = rd_err_slot == i[SLOT_W-1:0];
    end
  end

  assign rd_wait   = rd_busy_q & ~sl_done_q;
  assign rd_dat_ok = dat_valid_i && !(|dat_txnid_i[CCP_TXN_W-1:SLOT_W]) && |(rd_dat_oh & rd_wait);
  assign rd_err_ok = err_valid_i && !(|err_txnid_i[CCP_TXN_W-1:SLOT_W]) && |(rd_err_oh & rd_wait);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_flt_stray_q <= 1'b0;
    end else begin
      rd_flt_stray_q <= (dat_valid_i && !rd_dat_ok) || (err_valid_i && !rd_err_ok);
    end
  end

  assign flt_stray_o = rd_flt_stray_q;
  // Only a row with a piece not yet sent still holds its tail slot; otherwise the new piece
  // becomes the head directly and no slot is linked.
  assign rd_link     = rd_take && !pc_first_i && |(rd_cur_row_q & rw_head_ok_q);

  always @* begin
    for (i = 0; i < RD_SLOTS; i = i + 1) begin
      sl_next_ok_d[i] = sl_next_ok_q[i];
      sl_done_d[i]    = sl_done_q[i];
      sl_bad_d[i]     = sl_bad_q[i];
      if (rd_dat_ok && rd_dat_oh[i]) begin
        sl_bad_d[i]  = sl_bad_q[i] || dat_poison_i || dat_err_i;
        sl_done_d[i] = sl_done_q[i] || dat_beat_i;
      end
      if (rd_err_ok && rd_err_oh[i]) begin
        sl_bad_d[i]  = 1'b1;
        sl_done_d[i] = 1'b1;
      end
      if (rd_link && (rd_tail == i[SLOT_W-1:0])) begin
        sl_next_ok_d[i] = 1'b1;
      end
      // A new piece starts clean; an error piece has no line to wait for.
      if (rd_alloc_oh[i]) begin
        sl_next_ok_d[i] = 1'b0;
        sl_done_d[i]    = rd_pc_err;
        sl_bad_d[i]     = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_next_ok_q <= {RD_SLOTS{1'b0}};
      sl_done_q    <= {RD_SLOTS{1'b0}};
      sl_bad_q     <= {RD_SLOTS{1'b0}};
    end else begin
      sl_next_ok_q <= sl_next_ok_d;
      sl_done_q    <= sl_done_d;
      sl_bad_q     <= sl_bad_d;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < RD_SLOTS; i = i + 1) begin
      if (rd_alloc_oh[i]) begin
        sl_off_q[i*LOFF_W+:LOFF_W]          <= pc_off_i;
        sl_size_q[i*AXI_SIZE_W+:AXI_SIZE_W] <= pc_size_i;
        sl_beats_q[i*BEATS_W+:BEATS_W]      <= pc_beats_i;
        sl_plast_q[i]                       <= pc_last_i;
        sl_resp_q[i*AXI_RESP_W+:AXI_RESP_W] <= pc_resp_i;
      end
      if (rd_link && (rd_tail == i[SLOT_W-1:0])) begin
        sl_next_q[i*SLOT_W+:SLOT_W] <= rd_alloc_idx;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Row state: ID, head slot (one-hot and its index), tail slot
  // -------------------------------------------------------------------------
  reg  [RD_BURSTS*IOP_ID_W-1:0] rw_id_q;
  reg  [RD_BURSTS*RD_SLOTS-1:0] rw_head_q;  // row r at [r*RD_SLOTS +: RD_SLOTS]
  reg  [RD_BURSTS*RD_SLOTS-1:0] rw_head_d;
  reg  [  RD_BURSTS*SLOT_W-1:0] rw_head_idx_q;  // index of each row's head slot
  reg  [  RD_BURSTS*SLOT_W-1:0] rw_head_idx_d;
  reg  [  RD_BURSTS*SLOT_W-1:0] rw_tail_q;
  // Sender state used here
  reg                           snd_busy_q;
  reg  [          RD_SLOTS-1:0] snd_slot_q;  // one-hot slot being sent
  reg  [         RD_BURSTS-1:0] snd_row_q;  // one-hot row being sent
  reg                           snd_plast_q;
  wire                          snd_finish;  // last beat of the piece read this cycle
  reg  [            SLOT_W-1:0] snd_next;  // the sent slot's next link
  reg                           snd_next_ok;
  reg  [          RD_SLOTS-1:0] snd_next_oh;

  always @* begin
    rd_tail = {SLOT_W{1'b0}};
    for (i = 0; i < RD_BURSTS; i = i + 1) begin
      rd_tail = rd_tail | ({SLOT_W{rd_cur_row_q[i]}} & rw_tail_q[i*SLOT_W+:SLOT_W]);
    end
  end

  always @* begin
    snd_next    = {SLOT_W{1'b0}};
    snd_next_ok = 1'b0;
    for (i = 0; i < RD_SLOTS; i = i + 1) begin
      snd_next    = snd_next | ({SLOT_W{snd_slot_q[i]}} & sl_next_q[i*SLOT_W+:SLOT_W]);
      snd_next_ok = snd_next_ok | (snd_slot_q[i] && sl_next_ok_q[i]);
    end
    for (i = 0; i < RD_SLOTS; i = i + 1) begin
      snd_next_oh[i] = snd_next == i[SLOT_W-1:0];
    end
  end

  // Head of row r: a first piece starts it; a later piece becomes the head when the row has
  // no unsent piece, or when its head piece is finishing now without a linked successor (the
  // link is being written in this same cycle); a finishing piece passes the head to its link.
  always @* begin
    for (i = 0; i < RD_BURSTS; i = i + 1) begin
      rw_head_d[i*RD_SLOTS+:RD_SLOTS] = rw_head_q[i*RD_SLOTS+:RD_SLOTS];
      rw_head_idx_d[i*SLOT_W+:SLOT_W] = rw_head_idx_q[i*SLOT_W+:SLOT_W];
      rw_head_ok_d[i]                 = rw_head_ok_q[i];
      if (rd_take && rd_row[i] && (pc_first_i || !rw_head_ok_q[i] ||
                                   (snd_finish && snd_row_q[i] && !snd_next_ok))) begin
        rw_head_d[i*RD_SLOTS+:RD_SLOTS] = rd_free_oh_q;
        rw_head_idx_d[i*SLOT_W+:SLOT_W] = rd_free_idx_q;
        rw_head_ok_d[i]                 = 1'b1;
      end else if (snd_finish && snd_row_q[i]) begin
        rw_head_d[i*RD_SLOTS+:RD_SLOTS] = snd_next_oh;
        rw_head_idx_d[i*SLOT_W+:SLOT_W] = snd_next;
        rw_head_ok_d[i]                 = snd_next_ok && !snd_plast_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_head_ok_q  <= {RD_BURSTS{1'b0}};
      rw_head_q     <= {(RD_BURSTS * RD_SLOTS) {1'b0}};
      rw_head_idx_q <= {(RD_BURSTS * SLOT_W) {1'b0}};
    end else begin
      rw_head_ok_q  <= rw_head_ok_d;
      rw_head_q     <= rw_head_d;
      rw_head_idx_q <= rw_head_idx_d;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < RD_BURSTS; i = i + 1) begin
      if (rd_take && rd_row[i]) begin
        rw_tail_q[i*SLOT_W+:SLOT_W] <= rd_alloc_idx;
      end
      if (rd_take && pc_first_i && rd_row[i]) begin
        rw_id_q[i*IOP_ID_W+:IOP_ID_W] <= pc_id_i;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Answer choice: ordering table
  // -------------------------------------------------------------------------
  reg  [RD_BURSTS-1:0] rd_ans_req;
  wire [RD_BURSTS-1:0] rd_ans_gnt;
  wire                 snd_load;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RD_BURSTS-1:0] rd_ord_valid;  // the rows' own head flags are used
  wire [RD_BURSTS-1:0] rd_ord_head;  // applied inside the table
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [RD_BURSTS-1:0] rd_ans_ready_q;  // head piece complete, registered
  reg  [RD_BURSTS-1:0] rd_fin_row_q;  // row whose piece finished in the previous cycle

  // A row asks when its head piece is complete. The flag is registered to keep the head and
  // slot selects out of the grant path, so it is one cycle old: the row being sent and the row
  // whose piece finished in the previous cycle (its head has moved on since) do not ask.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ans_ready_q <= {RD_BURSTS{1'b0}};
      rd_fin_row_q   <= {RD_BURSTS{1'b0}};
    end else begin
      for (i = 0; i < RD_BURSTS; i = i + 1) begin
        rd_ans_ready_q[i] <= rw_head_ok_q[i] && |(rw_head_q[i*RD_SLOTS+:RD_SLOTS] & sl_done_q);
      end
      rd_fin_row_q <= snd_row_q & {RD_BURSTS{snd_finish}};
    end
  end

  always @* begin
    rd_ans_req = rd_ans_ready_q & ~rd_fin_row_q & ~(snd_row_q &{RD_BURSTS{snd_busy_q}});
  end

  ehn_iob_ord #(
    .IOP_ID_W(IOP_ID_W),
    .N_ROWS  (RD_BURSTS)
  ) u_ord (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid_i(rd_take && pc_first_i),
    .alloc_id_i   (pc_id_i),
    .alloc_ready_o(rd_ord_ready),
    .alloc_row_o  (rd_ord_row),
    .ans_req_i    (rd_ans_req),
    .ans_take_i   (snd_load),
    .ans_gnt_o    (rd_ans_gnt),
    .free_i       (snd_row_q & {RD_BURSTS{snd_finish && snd_plast_q}}),
    .valid_o      (rd_ord_valid),
    .head_o       (rd_ord_head)
  );

  // -------------------------------------------------------------------------
  // R sender, stage A: beat addresses and RAM reads
  // -------------------------------------------------------------------------
  reg  [            SLOT_W-1:0] snd_idx_q;
  reg  [            LOFF_W-1:0] snd_off_q;
  reg  [        AXI_SIZE_W-1:0] snd_size_q;
  reg  [           BEATS_W-1:0] snd_left_q;
  reg  [          IOP_ID_W-1:0] snd_id_q;
  reg  [        AXI_RESP_W-1:0] snd_resp_q;
  reg  [          RD_SLOTS-1:0] snd_gnt_slot;
  reg  [          IOP_ID_W-1:0] snd_gnt_id;
  reg  [            LOFF_W-1:0] snd_gnt_off;
  reg  [        AXI_SIZE_W-1:0] snd_gnt_size;
  reg  [           BEATS_W-1:0] snd_gnt_beats;
  reg                           snd_gnt_plast;
  reg  [        AXI_RESP_W-1:0] snd_gnt_resp;
  reg                           snd_gnt_bad;
  reg  [            SLOT_W-1:0] snd_gnt_idx;
  wire                          snd_issue;
  wire                          snd_space;
  wire [            LOFF_W-1:0] snd_step;  // bytes per beat
  wire [            LOFF_W-1:0] snd_off_next;
  wire [$clog2(RQ_DEPTH+1)-1:0] rq_count;
  reg                           stb_valid_q;

  // The granted row's head slot, then that slot's fields (AND-OR selects over one-hots).
  always @* begin
    snd_gnt_slot = {RD_SLOTS{1'b0}};
    snd_gnt_idx  = {SLOT_W{1'b0}};
    snd_gnt_id   = {IOP_ID_W{1'b0}};
    for (i = 0; i < RD_BURSTS; i = i + 1) begin
      snd_gnt_slot = snd_gnt_slot | ({RD_SLOTS{rd_ans_gnt[i]}} & rw_head_q[i*RD_SLOTS+:RD_SLOTS]);
      snd_gnt_idx  = snd_gnt_idx | ({SLOT_W{rd_ans_gnt[i]}} & rw_head_idx_q[i*SLOT_W+:SLOT_W]);
      snd_gnt_id   = snd_gnt_id | ({IOP_ID_W{rd_ans_gnt[i]}} & rw_id_q[i*IOP_ID_W+:IOP_ID_W]);
    end
  end

  always @* begin
    snd_gnt_off   = {LOFF_W{1'b0}};
    snd_gnt_size  = {AXI_SIZE_W{1'b0}};
    snd_gnt_beats = {BEATS_W{1'b0}};
    snd_gnt_plast = 1'b0;
    snd_gnt_resp  = {AXI_RESP_W{1'b0}};
    snd_gnt_bad   = 1'b0;
    for (i = 0; i < RD_SLOTS; i = i + 1) begin
      snd_gnt_off = snd_gnt_off | ({LOFF_W{snd_gnt_slot[i]}} & sl_off_q[i*LOFF_W+:LOFF_W]);
      snd_gnt_size  = snd_gnt_size |
          ({AXI_SIZE_W{snd_gnt_slot[i]}} & sl_size_q[i*AXI_SIZE_W+:AXI_SIZE_W]);
      snd_gnt_beats = snd_gnt_beats | ({BEATS_W{snd_gnt_slot[i]}} & sl_beats_q[i*BEATS_W+:BEATS_W]);
      snd_gnt_plast = snd_gnt_plast | (snd_gnt_slot[i] && sl_plast_q[i]);
      snd_gnt_resp  = snd_gnt_resp |
          ({AXI_RESP_W{snd_gnt_slot[i]}} & sl_resp_q[i*AXI_RESP_W+:AXI_RESP_W]);
      snd_gnt_bad = snd_gnt_bad | (snd_gnt_slot[i] && sl_bad_q[i]);
    end
  end

  // A beat is read only when the R queue has room for it and for the beat in stage B.
  assign snd_space = ({1'b0, rq_count} + {{($clog2(RQ_DEPTH + 1)) {1'b0}}, stb_valid_q}) < RQ_DEPTH;
  assign snd_issue = snd_busy_q && snd_space;
  assign snd_finish = snd_issue && (snd_left_q == {{(BEATS_W - 1) {1'b0}}, 1'b1});
  assign snd_load = (!snd_busy_q || snd_finish) && |rd_ans_gnt;
  assign rd_snd_free = snd_slot_q & {RD_SLOTS{snd_finish}};
  // Later beats are aligned to the size and follow on within the line.
  assign snd_step = {{(LOFF_W - 1) {1'b0}}, 1'b1} << snd_size_q;
  assign snd_off_next = (snd_off_q & ({LOFF_W{1'b1}} << snd_size_q)) + snd_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_busy_q <= 1'b0;
      snd_slot_q <= {RD_SLOTS{1'b0}};
      snd_row_q  <= {RD_BURSTS{1'b0}};
    end else begin
      if (snd_load) begin
        snd_busy_q <= 1'b1;
        snd_slot_q <= snd_gnt_slot;
        snd_row_q  <= rd_ans_gnt;
      end else if (snd_finish) begin
        snd_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (snd_load) begin
      snd_idx_q   <= snd_gnt_idx;
      snd_off_q   <= snd_gnt_off;
      snd_size_q  <= snd_gnt_size;
      snd_left_q  <= snd_gnt_beats;
      snd_plast_q <= snd_gnt_plast;
      snd_id_q    <= snd_gnt_id;
      snd_resp_q  <= snd_gnt_bad ? AXI_RESP_SLVERR : snd_gnt_resp;
    end else if (snd_issue) begin
      snd_off_q  <= snd_off_next;
      snd_left_q <= snd_left_q - {{(BEATS_W - 1) {1'b0}}, 1'b1};
    end
  end

  // -------------------------------------------------------------------------
  // Read-line RAM: rows {slot, beat} of 256 bits
  // -------------------------------------------------------------------------
  wire [EHN_BEAT_W-1:0] rd_ram_q;

  ehn_ram_2p #(
    .DEPTH(2 * RD_SLOTS),
    .WIDTH(EHN_BEAT_W)
  ) u_ram (
    .clk      (clk),
    .rd_en_i  (snd_issue),
    .rd_addr_i({snd_idx_q, snd_off_q[LOFF_W-1]}),
    .rd_data_o(rd_ram_q),
    .wr_en_i  (rd_dat_ok),
    .wr_addr_i({rd_dat_slot, dat_beat_i}),
    .wr_data_i(dat_data_i)
  );

  // -------------------------------------------------------------------------
  // R sender, stage B: chunk select into the R queue
  // -------------------------------------------------------------------------
  reg  [   N_CHUNK-1:0] stb_chunk_q;  // one-hot chunk of the RAM row
  reg  [  IOP_ID_W-1:0] stb_id_q;
  reg  [AXI_RESP_W-1:0] stb_resp_q;
  reg                   stb_last_q;
  reg  [IOP_DATA_W-1:0] stb_data;
  wire                  rq_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stb_valid_q <= 1'b0;
    end else begin
      stb_valid_q <= snd_issue;
    end
  end

  always @(posedge clk) begin
    if (snd_issue) begin
      for (i = 0; i < N_CHUNK; i = i + 1) begin
        stb_chunk_q[i] <= snd_off_q[LOFF_W-2:CH_LO] == i[CH_W-1:0];
      end
      stb_id_q   <= snd_id_q;
      stb_resp_q <= snd_resp_q;
      stb_last_q <= snd_plast_q && (snd_left_q == {{(BEATS_W - 1) {1'b0}}, 1'b1});
    end
  end

  // A beat answered with an error carries zero data.
  always @* begin
    stb_data = {IOP_DATA_W{1'b0}};
    for (i = 0; i < N_CHUNK; i = i + 1) begin
      stb_data = stb_data | ({IOP_DATA_W{stb_chunk_q[i] && (stb_resp_q == AXI_RESP_OKAY)}} &
                             rd_ram_q[i*IOP_DATA_W+:IOP_DATA_W]);
    end
  end

  ehn_fifo #(
    .WIDTH(RQ_W),
    .DEPTH(RQ_DEPTH)
  ) u_rq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (stb_valid_q),
    .in_ready_o (rq_in_ready),
    .in_data_i  ({stb_id_q, stb_data, stb_resp_q, stb_last_q}),
    .out_valid_o(rvalid_o),
    .out_ready_i(rready_i),
    .out_data_o ({rid_o, rdata_o, rresp_o, rlast_o}),
    .count_o    (rq_count)
  );

  // -------------------------------------------------------------------------
  // COMP_ACK event
  // -------------------------------------------------------------------------
  reg             rd_cack_q;
  reg [TRK_W-1:0] rd_cack_trk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cack_q <= 1'b0;
    end else begin
      rd_cack_q <= rd_dat_ok && dat_beat_i;
    end
  end

  always @(posedge clk) begin
    if (rd_dat_ok && dat_beat_i) begin
      rd_cack_trk_q <= dat_hid_i[TRK_W-1:0];
    end
  end

  assign cack_valid_o = rd_cack_q;
  assign cack_trk_o   = rd_cack_trk_q;

  // The R queue always has room for the beat in stage B (snd_space); its ready is unused, and
  // hid bits above the tracker index are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rd_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rd_unused = ^{rq_in_ready, rd_rq_count, dat_hid_i, dat_txnid_i, err_txnid_i};

endmodule
