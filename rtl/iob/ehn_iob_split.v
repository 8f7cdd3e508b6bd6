// ehn_iob_split: burst-to-line splitting of one side of an I/O port. From the decoded burst it
// forms one line piece per cycle: the largest run of beats whose addresses rise linearly within
// one 64-byte line (a new piece at every line boundary and, for WRAP, at the wrap point). Each
// piece carries its line, the byte offset of its first beat, the size, its beat count and
// whether it is the burst's first and last. A burst answered with an error becomes one piece of
// AxLEN + 1 beats. Address arithmetic stays inside the 4 KiB page: the decoder has refused an
// INCR that crosses one, and a wrap region is at most 256 bytes and aligned.
// Timing: subtract, three-way minimum and add on 13-bit values between registers; the wrap
// point is taken from the minimum's compare, not from the sum.
// Latency: a burst on dec_valid_i in cycle t has its first piece on pc_valid_o in t+1 and one
// more piece per cycle while pc_ready_i is high.
// Handshakes: valid/ready on both sides. dec_ready_o is high in the cycle the burst's last
// piece is loaded into the piece register; pc_valid_o and its fields are held until pc_ready_i.

module ehn_iob_split (
  clk,
  rst_n,
  // Decoded burst
  dec_valid_i,
  dec_ready_o,
  dec_id_i,
  dec_addr_i,
  dec_len_i,
  dec_size_i,
  dec_wrap_i,
  dec_resp_i,
  dec_bytes_i,
  dec_wrap_lo_i,
  dec_wrap_hi_i,
  // Line pieces
  pc_valid_o,
  pc_ready_i,
  pc_id_o,
  pc_line_o,
  pc_off_o,
  pc_size_o,
  pc_beats_o,
  pc_first_o,
  pc_last_o,
  pc_resp_o
);

  parameter IOP_ID_W = 4;  // AXI ID width, 1 to 8
  parameter PA_W = 40;  // physical address width, 32 to 52

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam PAGE_W = 12;  // 4 KiB page offset
  localparam BYTES_W = PAGE_W + 1;
  localparam LOFF_W = EHN_LINE_OFF_W;  // byte offset within a line
  localparam CHUNK_W = LOFF_W + 1;  // bytes of one piece, 1 to 64
  localparam BEATS_W = AXI_LEN_W + 1;  // beats of one piece, 1 to 256
  localparam PC_W = IOP_ID_W + LINE_W + LOFF_W + AXI_SIZE_W + BEATS_W + 2 + AXI_RESP_W;

  input wire clk;
  input wire rst_n;
  input wire dec_valid_i;
  output wire dec_ready_o;
  input wire [IOP_ID_W-1:0] dec_id_i;
  input wire [PA_W-1:0] dec_addr_i;
  input wire [AXI_LEN_W-1:0] dec_len_i;
  input wire [AXI_SIZE_W-1:0] dec_size_i;
  input wire dec_wrap_i;
  input wire [AXI_RESP_W-1:0] dec_resp_i;
  input wire [BYTES_W-1:0] dec_bytes_i;
  input wire [PAGE_W-1:0] dec_wrap_lo_i;
  input wire [BYTES_W-1:0] dec_wrap_hi_i;
  output wire pc_valid_o;
  input wire pc_ready_i;
  output wire [IOP_ID_W-1:0] pc_id_o;
  output wire [LINE_W-1:0] pc_line_o;  // line address
  output wire [LOFF_W-1:0] pc_off_o;  // byte offset of the first beat (unaligned allowed)
  output wire [AXI_SIZE_W-1:0] pc_size_o;  // transfer size
  output wire [BEATS_W-1:0] pc_beats_o;  // beats in the piece
  output wire pc_first_o;  // first piece of its burst
  output wire pc_last_o;  // last piece of its burst
  output wire [AXI_RESP_W-1:0] pc_resp_o;  // burst answer decided by the decoder

  generate
    if (IOP_ID_W < 1 || IOP_ID_W > 8) begin : g_bad_id_w
      $error("ehn_iob_split: IOP_ID_W must be 1 to 8");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_iob_split: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Burst position: the page offset and bytes left after the pieces already formed
  // -------------------------------------------------------------------------
  reg                spl_busy_q;  // the burst in dec_* has pieces formed already
  reg                spl_busy_d;
  reg  [ PAGE_W-1:0] spl_cur_q;  // aligned page offset of the next piece
  reg  [BYTES_W-1:0] spl_rem_q;  // bytes of the burst not yet in a piece
  wire [ PAGE_W-1:0] spl_cur;
  wire [BYTES_W-1:0] spl_rem;
  wire [ PAGE_W-1:0] spl_size_mask;
  wire [ PAGE_W-1:0] spl_al;  // aligned page offset of this piece's first beat
  wire               spl_err;

  assign spl_err       = dec_resp_i != AXI_RESP_OKAY;
  assign spl_size_mask = ~({PAGE_W{1'b1}} << dec_size_i);
  assign spl_cur       = spl_busy_q ? spl_cur_q : dec_addr_i[PAGE_W-1:0];
  assign spl_rem       = spl_busy_q ? spl_rem_q : dec_bytes_i;
  assign spl_al        = spl_cur & ~spl_size_mask;

  // -------------------------------------------------------------------------
  // Piece length: the minimum of bytes to the line end, to the wrap end and to the burst end
  // -------------------------------------------------------------------------
  wire [CHUNK_W-1:0] spl_to_line;
  wire [BYTES_W-1:0] spl_to_wrap;
  wire               spl_wrap_first;  // the wrap end comes no later than the line end
  reg  [CHUNK_W-1:0] spl_edge;  // bytes to the nearer of line end and wrap end
  wire               spl_rem_first;  // the burst ends before that edge
  wire [CHUNK_W-1:0] spl_chunk;
  wire [BEATS_W-1:0] spl_beats;
  wire               spl_last;
  wire [ PAGE_W-1:0] spl_next;

  assign spl_to_line = {1'b1, {LOFF_W{1'b0}}} - {1'b0, spl_al[LOFF_W-1:0]};
  assign spl_to_wrap = dec_wrap_hi_i - {1'b0, spl_al};
  assign spl_wrap_first = dec_wrap_i && (spl_to_wrap <= {{(BYTES_W - CHUNK_W) {1'b0}},
                                                         spl_to_line});

  always @* begin
    spl_edge = spl_to_line;
    if (spl_wrap_first) begin
      spl_edge = spl_to_wrap[CHUNK_W-1:0];
    end
  end

  assign spl_rem_first = spl_rem <= {{(BYTES_W - CHUNK_W) {1'b0}}, spl_edge};
  assign spl_chunk = spl_rem_first ? spl_rem[CHUNK_W-1:0] : spl_edge;
  assign spl_last = spl_err || spl_rem_first;
  assign spl_beats     = spl_err ? {1'b0, dec_len_i} + 9'd1 :
      {{(BEATS_W - CHUNK_W) {1'b0}}, spl_chunk >> dec_size_i};
  // At the wrap end the next piece starts at the region's start; at a line end (or inside a
  // region larger than a line) it follows on.
  assign spl_next      = spl_wrap_first ? dec_wrap_lo_i :
      spl_al + {{(PAGE_W - CHUNK_W) {1'b0}}, spl_chunk};

  // -------------------------------------------------------------------------
  // Piece register
  // -------------------------------------------------------------------------
  reg             spl_pc_valid_q;
  reg             spl_pc_valid_d;
  reg  [PC_W-1:0] spl_pc_q;
  wire            spl_free;
  wire            spl_load;

  assign spl_free    = !spl_pc_valid_q || pc_ready_i;
  assign spl_load    = dec_valid_i && spl_free;
  assign dec_ready_o = spl_load && spl_last;

  always @* begin
    spl_pc_valid_d = spl_pc_valid_q;
    if (spl_free) begin
      spl_pc_valid_d = dec_valid_i;
    end
  end

  always @* begin
    spl_busy_d = spl_busy_q;
    if (spl_load) begin
      spl_busy_d = !spl_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spl_pc_valid_q <= 1'b0;
      spl_busy_q     <= 1'b0;
    end else begin
      spl_pc_valid_q <= spl_pc_valid_d;
      spl_busy_q     <= spl_busy_d;
    end
  end

  always @(posedge clk) begin
    if (spl_load) begin
      spl_cur_q <= spl_next;
      spl_rem_q <= spl_rem - {{(BYTES_W - CHUNK_W) {1'b0}}, spl_chunk};
      spl_pc_q <= {
        dec_id_i,
        dec_addr_i[PA_W-1:PAGE_W],
        spl_al[PAGE_W-1:LOFF_W],
        spl_cur[LOFF_W-1:0],
        dec_size_i,
        spl_beats,
        !spl_busy_q,
        spl_last,
        dec_resp_i
      };
    end
  end

  assign pc_valid_o = spl_pc_valid_q;
  assign {pc_id_o, pc_line_o, pc_off_o, pc_size_o, pc_beats_o, pc_first_o, pc_last_o,
          pc_resp_o} = spl_pc_q;

endmodule
