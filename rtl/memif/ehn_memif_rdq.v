// ehn_memif_rdq: read queue and AR channel of one memory port.
// A read accepted in cycle t is on ARVALID in cycle t+1: with the queue empty it is written
// straight into the AR output register, otherwise it waits in an RDQ_DEPTH-entry FIFO
// behind older reads. The AR register drives the AXI AR channel directly (no logic after it
// but constant fields), and a new AR leaves every cycle while ARREADY is high.
// in_ready_o is the FIFO's registered "not full"; capacity is RDQ_DEPTH + 1 reads.
// ARID = tracker entry (zero-extended, bit TRK_W clear); ARLEN 1, ARSIZE 5, INCR: one line.
// Ordering: reads leave in acceptance order. Handshakes: valid/ready in, AXI AR out.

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
  parameter RDQ_DEPTH = 4;  // FIFO entries behind the AR register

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
  endgenerate

  wire              rdq_fifo_in_valid;
  wire              rdq_fifo_in_ready;
  wire              rdq_fifo_out_valid;
  wire [   Q_W-1:0] rdq_fifo_out_data;
  wire              rdq_ar_free;
  wire              rdq_bypass;
  reg               rdq_ar_valid_q;
  reg               rdq_ar_valid_d;
  reg  [   Q_W-1:0] rdq_ar_data_q;
  wire [ TRK_W-1:0] rdq_ar_trk;
  wire [LINE_W-1:0] rdq_ar_line;

  // The AR register takes a new read when it is empty or its read leaves this cycle.
  assign rdq_ar_free       = !rdq_ar_valid_q || mem_arready_i;
  // Bypass only with the FIFO empty, so a new read never overtakes a waiting one.
  assign rdq_bypass        = rdq_ar_free && !rdq_fifo_out_valid;
  assign rdq_fifo_in_valid = in_valid_i && !rdq_bypass;
  assign in_ready_o        = rdq_fifo_in_ready;

  ehn_fifo #(
    .WIDTH(Q_W),
    .DEPTH(RDQ_DEPTH)
  ) u_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rdq_fifo_in_valid),
    .in_ready_o (rdq_fifo_in_ready),
    .in_data_i  ({in_trk_i, in_line_i}),
    .out_valid_o(rdq_fifo_out_valid),
    .out_ready_i(rdq_ar_free),
    .out_data_o (rdq_fifo_out_data),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()                        // occupancy not needed: in_ready_o is the full flag
    /* verilator lint_on PINCONNECTEMPTY */
  );

  always @* begin
    rdq_ar_valid_d = rdq_ar_valid_q;
    if (rdq_ar_free) begin
      rdq_ar_valid_d = rdq_fifo_out_valid || in_valid_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_ar_valid_q <= 1'b0;
    end else begin
      rdq_ar_valid_q <= rdq_ar_valid_d;
    end
  end

  always @(posedge clk) begin
    if (rdq_ar_free) begin
      rdq_ar_data_q <= rdq_fifo_out_valid ? rdq_fifo_out_data : {in_trk_i, in_line_i};
    end
  end

  assign {rdq_ar_trk, rdq_ar_line} = rdq_ar_data_q;

  assign mem_arid_o                = {{(MEM_ID_W - TRK_W) {1'b0}}, rdq_ar_trk};
  assign mem_araddr_o              = {rdq_ar_line, {EHN_LINE_OFF_W{1'b0}}};
  assign mem_arlen_o               = RDQ_AXLEN;
  assign mem_arsize_o              = RDQ_AXSIZE;
  assign mem_arburst_o             = AXI_BURST_INCR;
  assign mem_arlock_o              = 1'b0;
  assign mem_arcache_o             = RDQ_AXCACHE;
  assign mem_arprot_o              = {AXI_PROT_W{1'b0}};
  assign mem_arqos_o               = {AXI_QOS_W{1'b0}};
  assign mem_arvalid_o             = rdq_ar_valid_q;

endmodule
