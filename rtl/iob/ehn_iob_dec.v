// ehn_iob_dec: one AXI4 address channel (AR or AW) of an I/O port: skid buffer, burst checks
// and the decoded-burst register. The checks (doc/units/iobridge.rst, burst handling) pick the
// burst's answer: SLVERR for a reserved burst type, a size above the data width, FIXED with
// more than one beat, an illegal WRAP length or an unaligned WRAP start, or an INCR crossing a
// 4 KiB boundary; DECERR for an address at or above 2^PA_W; OKAY otherwise (an exclusive access
// is served as a normal one). FIXED with one beat is passed on as INCR.
// Latency: AxVALID/AxREADY handshake in cycle 0, skid register in cycle 1, decoded burst on
// dec_valid_o in cycle 2. flt_proto_o / flt_excl_o pulse in the cycle the burst is on
// dec_valid_o for the first time.
// Handshakes: valid/ready on the AXI side (ax_ready_o is registered) and on the decoded side
// (dec_valid_o and its fields are held until dec_ready_i).

module ehn_iob_dec (
  clk,
  rst_n,
  // AXI4 address channel (AR or AW)
  ax_valid_i,
  ax_ready_o,
  ax_id_i,
  ax_addr_i,
  ax_len_i,
  ax_size_i,
  ax_burst_i,
  ax_lock_i,
  // Decoded burst, to the splitter
  dec_valid_o,
  dec_ready_i,
  dec_id_o,
  dec_addr_o,
  dec_len_o,
  dec_size_o,
  dec_wrap_o,
  dec_resp_o,
  dec_bytes_o,
  dec_wrap_lo_o,
  dec_wrap_hi_o,
  // Fault events
  flt_proto_o,
  flt_excl_o
);

  parameter IOP_DATA_W = 128;  // AXI data width, 64 or 128
  parameter IOP_ID_W = 4;  // AXI ID width, 1 to 8
  parameter IOP_ADDR_W = 40;  // AXI address width, PA_W to 64
  parameter PA_W = 40;  // physical address width, 32 to 52

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STRB_W = IOP_DATA_W / 8;
  localparam SIZE_MAX_I = $clog2(STRB_W);
  localparam [AXI_SIZE_W-1:0] SIZE_MAX = SIZE_MAX_I[AXI_SIZE_W-1:0];  // widest transfer size
  localparam PAGE_W = 12;  // 4 KiB page offset
  localparam BYTES_W = PAGE_W + 1;  // burst bytes, up to 4096
  localparam AX_W = IOP_ID_W + IOP_ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + 1;

  input wire clk;
  input wire rst_n;
  input wire ax_valid_i;
  output wire ax_ready_o;
  input wire [IOP_ID_W-1:0] ax_id_i;
  input wire [IOP_ADDR_W-1:0] ax_addr_i;
  input wire [AXI_LEN_W-1:0] ax_len_i;
  input wire [AXI_SIZE_W-1:0] ax_size_i;
  input wire [AXI_BURST_W-1:0] ax_burst_i;
  input wire ax_lock_i;
  output wire dec_valid_o;
  input wire dec_ready_i;
  output wire [IOP_ID_W-1:0] dec_id_o;  // AxID
  output wire [PA_W-1:0] dec_addr_o;  // AxADDR within the physical range
  output wire [AXI_LEN_W-1:0] dec_len_o;  // AxLEN
  output wire [AXI_SIZE_W-1:0] dec_size_o;  // AxSIZE
  output wire dec_wrap_o;  // WRAP burst (FIXED with one beat is INCR)
  output wire [AXI_RESP_W-1:0] dec_resp_o;  // OKAY, SLVERR or DECERR
  output wire [BYTES_W-1:0] dec_bytes_o;  // (AxLEN + 1) << AxSIZE (legal bursts)
  output wire [PAGE_W-1:0] dec_wrap_lo_o;  // WRAP: lowest address of the wrap region
  output wire [BYTES_W-1:0] dec_wrap_hi_o;  // WRAP: wrap region end (exclusive)
  output wire flt_proto_o;
  output wire flt_excl_o;

  generate
    if (IOP_DATA_W != 64 && IOP_DATA_W != 128) begin : g_bad_data_w
      $error("ehn_iob_dec: IOP_DATA_W must be 64 or 128");
    end
    if (IOP_ID_W < 1 || IOP_ID_W > 8) begin : g_bad_id_w
      $error("ehn_iob_dec: IOP_ID_W must be 1 to 8");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_iob_dec: PA_W must be 32 to 52");
    end
    if (IOP_ADDR_W < PA_W || IOP_ADDR_W > 64) begin : g_bad_addr_w
      $error("ehn_iob_dec: IOP_ADDR_W must be PA_W to 64");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Skid buffer: registered AxREADY and a registered word for the checks
  // -------------------------------------------------------------------------
  wire                   dec_sk_valid;
  wire                   dec_sk_ready;
  wire [       AX_W-1:0] dec_sk_data;
  wire [   IOP_ID_W-1:0] dec_sk_id;
  wire [ IOP_ADDR_W-1:0] dec_sk_addr;
  wire [  AXI_LEN_W-1:0] dec_sk_len;
  wire [ AXI_SIZE_W-1:0] dec_sk_size;
  wire [AXI_BURST_W-1:0] dec_sk_burst;
  wire                   dec_sk_lock;

  ehn_skid #(
    .WIDTH(AX_W)
  ) u_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (ax_valid_i),
    .in_ready_o (ax_ready_o),
    .in_data_i  ({ax_id_i, ax_addr_i, ax_len_i, ax_size_i, ax_burst_i, ax_lock_i}),
    .out_valid_o(dec_sk_valid),
    .out_ready_i(dec_sk_ready),
    .out_data_o (dec_sk_data)
  );

  assign {dec_sk_id, dec_sk_addr, dec_sk_len, dec_sk_size, dec_sk_burst, dec_sk_lock} = dec_sk_data;

  // -------------------------------------------------------------------------
  // Burst checks, on the skid register's word
  // -------------------------------------------------------------------------
  wire [    PAGE_W-1:0] dec_size_mask;  // bytes below the transfer size
  wire [    PAGE_W-1:0] dec_start;  // page offset of the first beat, aligned to the size
  wire [   BYTES_W-1:0] dec_bytes;
  wire [     BYTES_W:0] dec_end;  // aligned start plus burst bytes
  wire [   BYTES_W-1:0] dec_wrap_lo;
  wire                  dec_bad_type;
  wire                  dec_bad_size;
  wire                  dec_bad_fixed;
  wire                  dec_wrap_len_ok;
  wire                  dec_bad_wrap;
  wire                  dec_bad_page;
  wire                  dec_outside;
  wire                  dec_slverr;
  wire                  dec_is_wrap;
  reg  [AXI_RESP_W-1:0] dec_resp;

  assign dec_bad_type = dec_sk_burst == 2'd3;
  assign dec_bad_size = dec_sk_size > SIZE_MAX;
  assign dec_bad_fixed = (dec_sk_burst == AXI_BURST_FIXED) && (dec_sk_len != 8'd0);
  assign dec_is_wrap = dec_sk_burst == AXI_BURST_WRAP;

  // The mask and the byte count are only used when the size is legal (at most 16 bytes), so
  // the shifts are bounded by SIZE_MAX and stay within the page widths.
  assign dec_size_mask = ~({PAGE_W{1'b1}} << dec_sk_size);
  assign dec_start = dec_sk_addr[PAGE_W-1:0] & ~dec_size_mask;
  assign dec_bytes = {{(BYTES_W - AXI_LEN_W - 1) {1'b0}}, {1'b0, dec_sk_len} + 9'd1} << dec_sk_size;
  assign dec_end = {2'b00, dec_start} + {1'b0, dec_bytes};

  assign dec_wrap_len_ok = (dec_sk_len == 8'd1) || (dec_sk_len == 8'd3) ||
      (dec_sk_len == 8'd7) || (dec_sk_len == 8'd15);
  assign dec_bad_wrap = dec_is_wrap &&
      (!dec_wrap_len_ok || ((dec_sk_addr[PAGE_W-1:0] & dec_size_mask) != {PAGE_W{1'b0}}));
  // INCR (and FIXED with one beat): the last byte must stay in the first byte's page.
  assign dec_bad_page = !dec_is_wrap && (dec_end > {2'b01, {PAGE_W{1'b0}}});

  generate
    if (IOP_ADDR_W > PA_W) begin : g_outside
      assign dec_outside = |dec_sk_addr[IOP_ADDR_W-1:PA_W];
    end else begin : g_no_outside
      assign dec_outside = 1'b0;
    end
  endgenerate

  assign dec_slverr = dec_bad_type || dec_bad_size || dec_bad_fixed || dec_bad_wrap || dec_bad_page;

  always @* begin
    dec_resp = AXI_RESP_OKAY;
    if (dec_slverr) begin
      dec_resp = AXI_RESP_SLVERR;
    end else if (dec_outside) begin
      dec_resp = AXI_RESP_DECERR;
    end
  end

  // A wrap region is aligned to its size (a power of two for the legal lengths).
  assign dec_wrap_lo = {1'b0, dec_sk_addr[PAGE_W-1:0]} & ~(dec_bytes - 13'd1);

  // -------------------------------------------------------------------------
  // Decoded-burst register
  // -------------------------------------------------------------------------
  localparam DEC_W = IOP_ID_W + PA_W + AXI_LEN_W + AXI_SIZE_W + 1 + AXI_RESP_W + BYTES_W +
      PAGE_W + BYTES_W;

  wire [DEC_W-1:0] dec_word;
  wire [DEC_W-1:0] dec_out;
  wire             dec_load;
  reg              dec_proto_q;
  reg              dec_proto_d;
  reg              dec_excl_q;
  reg              dec_excl_d;

  assign dec_word = {
    dec_sk_id,
    dec_sk_addr[PA_W-1:0],
    dec_sk_len,
    dec_sk_size,
    dec_is_wrap,
    dec_resp,
    dec_bytes,
    dec_wrap_lo[PAGE_W-1:0],
    dec_wrap_lo + dec_bytes
  };

  ehn_pipe_reg #(
    .WIDTH(DEC_W)
  ) u_reg (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (dec_sk_valid),
    .in_ready_o (dec_sk_ready),
    .in_data_i  (dec_word),
    .out_valid_o(dec_valid_o),
    .out_ready_i(dec_ready_i),
    .out_data_o (dec_out)
  );

  assign dec_load = dec_sk_valid && dec_sk_ready;
  assign {dec_id_o, dec_addr_o, dec_len_o, dec_size_o, dec_wrap_o, dec_resp_o, dec_bytes_o,
          dec_wrap_lo_o, dec_wrap_hi_o} = dec_out;

  // Fault events, registered with the burst: they pulse in its first cycle on dec_valid_o.
  // The exclusive event counts only bursts served normally (an error answer comes first).
  always @* begin
    dec_proto_d = dec_load && (dec_resp != AXI_RESP_OKAY);
    dec_excl_d  = dec_load && dec_sk_lock && (dec_resp == AXI_RESP_OKAY);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_proto_q <= 1'b0;
      dec_excl_q  <= 1'b0;
    end else begin
      dec_proto_q <= dec_proto_d;
      dec_excl_q  <= dec_excl_d;
    end
  end

  assign flt_proto_o = dec_proto_q;
  assign flt_excl_o  = dec_excl_q;

endmodule
