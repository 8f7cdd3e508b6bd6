// ehn_memif_rdq: read queue and AR channel of one memory port.
// A read accepted in cycle t is on ARVALID in cycle t+1 behind an idle port. The AR channel is
// driven by a two-entry AR queue (ehn_fifo; only constant fields are added after it). A read
// goes straight into the AR queue when nothing waits in the RAM behind it and the queue has
// room; otherwise it is written into a RDQ_DEPTH-word ehn_ram_2p, whose oldest word is read
// into the AR queue while the queue is sure to have room a cycle later. So a new AR leaves
// every cycle while ARREADY is high, and reads leave in acceptance order.
// Capacity: RDQ_DEPTH + 2 reads; the caller never offers more than RDQ_DEPTH reads at once
// (in_ready_o, the "RAM not full" flag, is for checkers).
// ARID = tracker entry (zero-extended, bit TRK_W clear); ARLEN 1, ARSIZE 5, INCR: one line.
// Handshakes: valid/ready in, AXI AR out.

module ehn_memif_rdq (
  clk,
  rst_n,
  in_valid_i,
  in_ready_o,
  in_trk_i,
  in_line_i,
  mem_arid_o,
  mem_araddr_o,
  mem_arlen_o,
  mem_arsize_o,
  mem_arburst_o,
  mem_arlock_o,
  mem_arcache_o,
  mem_arprot_o,
  mem_arqos_o,
  mem_arvalid_o,
  mem_arready_i
);

  parameter TRK_DEPTH = 128;  // tracker entries
  parameter PA_W = 40;  // physical address width
  parameter RDQ_DEPTH = 128;  // RAM words behind the AR queue, power of 2

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam Q_W = TRK_W + LINE_W;  // {trk, line}

  // AR field values of a one-line read
  localparam [AXI_LEN_W-1:0] RDQ_AXLEN = 8'd1;  // two beats
  localparam [AXI_SIZE_W-1:0] RDQ_AXSIZE = 3'd5;  // 32 bytes per beat
  localparam [AXI_CACHE_W-1:0] RDQ_AXCACHE = 4'b0011;  // bufferable, modifiable

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Read requests for this port
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [TRK_W-1:0] in_trk_i;
  input wire [LINE_W-1:0] in_line_i;
  // AXI4 AR channel
  output wire [MEM_ID_W-1:0] mem_arid_o;
  output wire [PA_W-1:0] mem_araddr_o;
  output wire [AXI_LEN_W-1:0] mem_arlen_o;
  output wire [AXI_SIZE_W-1:0] mem_arsize_o;
  output wire [AXI_BURST_W-1:0] mem_arburst_o;
  output wire mem_arlock_o;
  output wire [AXI_CACHE_W-1:0] mem_arcache_o;
  output wire [AXI_PROT_W-1:0] mem_arprot_o;
  output wire [AXI_QOS_W-1:0] mem_arqos_o;
  output wire mem_arvalid_o;
  input wire mem_arready_i;

  generate
    if (TRK_W >= MEM_ID_W) begin : g_bad_id_w
      $error("ehn_memif_rdq: ARID must hold the tracker index and a clear top bit");
    end
    if (RDQ_DEPTH < 2 || (1 << $clog2(RDQ_DEPTH)) != RDQ_DEPTH) begin : g_bad_depth
      $error("ehn_memif_rdq: RDQ_DEPTH must be a power of 2, at least 2");
    end
  endgenerate

  localparam PTR_W = $clog2(RDQ_DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] CNT_FULL = RDQ_DEPTH[CNT_W-1:0];
  localparam ARQ_DEPTH = 2;

  // -------------------------------------------------------------------------
  // Backing RAM: write at the tail, read the head into the AR queue
  // -------------------------------------------------------------------------
  reg  [ PTR_W-1:0] rdq_wr_ptr_q;
  reg  [ PTR_W-1:0] rdq_rd_ptr_q;
  reg  [ CNT_W-1:0] rdq_ram_cnt_q;  // words in the RAM not yet read
  reg  [ CNT_W-1:0] rdq_ram_cnt_d;
  reg               rdq_ld_q;  // a RAM read was issued in the previous cycle
  wire              rdq_bypass;  // the accepted read goes straight into the AR queue
  wire              rdq_ram_wr;
  wire              rdq_ram_rd;
  wire [   Q_W-1:0] rdq_ram_data;
  wire              rdq_arq_ready;
  wire              rdq_arq_pop;
  wire [       1:0] rdq_arq_count;
  wire [       2:0] rdq_arq_next;  // AR queue occupancy a cycle later, without new words
  wire [   Q_W-1:0] rdq_ar_data;
  wire [ TRK_W-1:0] rdq_ar_trk;
  wire [LINE_W-1:0] rdq_ar_line;

  assign rdq_bypass = in_valid_i && (rdq_ram_cnt_q == {CNT_W{1'b0}}) && !rdq_ld_q && rdq_arq_ready;
  assign rdq_ram_wr = in_valid_i && !rdq_bypass;
  assign rdq_arq_next = {1'b0, rdq_arq_count} + {2'b00, rdq_ld_q} - {2'b00, rdq_arq_pop};
  assign rdq_ram_rd = (rdq_ram_cnt_q != {CNT_W{1'b0}}) && (rdq_arq_next < ARQ_DEPTH);
  assign in_ready_o = (rdq_ram_cnt_q != CNT_FULL);

  always @* begin
    rdq_ram_cnt_d = rdq_ram_cnt_q;
    if (rdq_ram_wr && !rdq_ram_rd) begin
      rdq_ram_cnt_d = rdq_ram_cnt_q + CNT_ONE;
    end else if (rdq_ram_rd && !rdq_ram_wr) begin
      rdq_ram_cnt_d = rdq_ram_cnt_q - CNT_ONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_wr_ptr_q  <= {PTR_W{1'b0}};
      rdq_rd_ptr_q  <= {PTR_W{1'b0}};
      rdq_ram_cnt_q <= {CNT_W{1'b0}};
      rdq_ld_q      <= 1'b0;
    end else begin
      rdq_wr_ptr_q  <= rdq_ram_wr ? rdq_wr_ptr_q + PTR_ONE : rdq_wr_ptr_q;
      rdq_rd_ptr_q  <= rdq_ram_rd ? rdq_rd_ptr_q + PTR_ONE : rdq_rd_ptr_q;
      rdq_ram_cnt_q <= rdq_ram_cnt_d;
      rdq_ld_q      <= rdq_ram_rd;
    end
  end

  // The head is read only when it was written in an earlier cycle (count above zero), so a
  // read never meets the write of its own address.
  ehn_ram_2p #(
    .DEPTH(RDQ_DEPTH),
    .WIDTH(Q_W)
  ) u_ram (
    .clk      (clk),
    .rd_en_i  (rdq_ram_rd),
    .rd_addr_i(rdq_rd_ptr_q),
    .rd_data_o(rdq_ram_data),
    .wr_en_i  (rdq_ram_wr),
    .wr_addr_i(rdq_wr_ptr_q),
    .wr_data_i({in_trk_i, in_line_i})
  );

  // -------------------------------------------------------------------------
  // AR queue: a bypassed read or the RAM word of the previous cycle's read (never both:
  // a bypass needs an empty RAM and no read in flight)
  // -------------------------------------------------------------------------
  assign rdq_arq_pop = mem_arvalid_o && mem_arready_i;

  // The RAM read is issued only while the AR queue has room for its word a cycle later.
  ehn_fifo #(
    .WIDTH(Q_W),
    .DEPTH(ARQ_DEPTH)
  ) u_arq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rdq_bypass || rdq_ld_q),
    .in_ready_o (rdq_arq_ready),
    .in_data_i  (rdq_ld_q ? rdq_ram_data : {in_trk_i, in_line_i}),
    .out_valid_o(mem_arvalid_o),
    .out_ready_i(mem_arready_i),
    .out_data_o (rdq_ar_data),
    .count_o    (rdq_arq_count)
  );

  assign {rdq_ar_trk, rdq_ar_line} = rdq_ar_data;

  assign mem_arid_o                = {{(MEM_ID_W - TRK_W) {1'b0}}, rdq_ar_trk};
  assign mem_araddr_o              = {rdq_ar_line, {EHN_LINE_OFF_W{1'b0}}};
  assign mem_arlen_o               = RDQ_AXLEN;
  assign mem_arsize_o              = RDQ_AXSIZE;
  assign mem_arburst_o             = AXI_BURST_INCR;
  assign mem_arlock_o              = 1'b0;
  assign mem_arcache_o             = RDQ_AXCACHE;
  assign mem_arprot_o              = {AXI_PROT_W{1'b0}};
  assign mem_arqos_o               = {AXI_QOS_W{1'b0}};

endmodule
