// ehn_sm_flt: fault collector of the safety manager.
// Takes one fault record {port, tracker entry, locator, line} per source and cycle
// (flt_valid_i) with the number of the source's events in that cycle (flt_num_i) and the
// coherent ports they name as faulty clients (flt_ports_i); a record counts when its source is
// enabled in HN_FLT_EN. Keeps HN_FLT_STATUS (sticky per source, write 1 to clear, set wins), a
// saturating 8-bit event count per source (HN_FLT_CNTn, cleared with the status bit), the
// first-error log HN_FLT_LOG0-2 (the lowest-numbered counting source of the first cycle with
// one; class FATAL when the source's HN_FLT_FATAL bit is set, its base class otherwise), the
// per-source LOST flags and HN_FLT_OVF.OVF (an enabled event that is not logged), and the
// automatic isolation requests (HN_CTRL.ISO_AUTO: every coherent port named by a fatal event of
// CCP_PARITY, CCP_ILLEGAL, SNP_TMO or CCP_TMO).
// Latency: an event in cycle t sets status, count, log, LOST and OVF in t+1; irq_fault_o and
// fault_n_o are registered from the status and follow in t+2; iso_set_o is combinational (the
// isolation register is set in t+1). Handshakes: none; every event is taken.

module ehn_sm_flt (
  clk,
  rst_n,
  flt_valid_i,
  flt_port_i,
  flt_trk_i,
  flt_loc_i,
  flt_line_i,
  flt_num_i,
  flt_ports_i,
  cfg_flt_en_i,
  cfg_flt_fatal_i,
  cfg_iso_auto_i,
  rg_status_clr_i,
  rg_ovf_clr_i,
  rg_lost_clr_i,
  rg_log_clr_i,
  status_o,
  cnt_o,
  log0_o,
  log1_o,
  log2_o,
  ovf_o,
  lost_o,
  iso_set_o,
  irq_fault_o,
  fault_n_o
);

  parameter N_CCP = 8;  // coherent ports
  parameter TRK_DEPTH = 128;  // tracker entries
  parameter PA_W = 40;  // physical address width

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  `include "ehn_sm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Fault records, one per source
  input wire [FLT_N-1:0] flt_valid_i;
  input wire [FLT_N*SRC_W-1:0] flt_port_i;
  input wire [FLT_N*TRK_W-1:0] flt_trk_i;
  input wire [FLT_N*FLT_LOC_W-1:0] flt_loc_i;  // {ASET, WAY}
  input wire [FLT_N*LINE_W-1:0] flt_line_i;
  input wire [FLT_N*FLT_NUM_W-1:0] flt_num_i;  // events of the source in this cycle
  input wire [FLT_N*N_CCP-1:0] flt_ports_i;  // coherent ports named as faulty clients
  // Configuration
  input wire [FLT_N-1:0] cfg_flt_en_i;
  input wire [FLT_N-1:0] cfg_flt_fatal_i;
  input wire cfg_iso_auto_i;
  // Register writes (one-cycle pulses)
  input wire [FLT_N-1:0] rg_status_clr_i;
  input wire rg_ovf_clr_i;
  input wire [FLT_N-1:0] rg_lost_clr_i;
  input wire rg_log_clr_i;
  // Register views
  output wire [FLT_N-1:0] status_o;
  output wire [FLT_N*FLT_CNT_W-1:0] cnt_o;
  output wire [REG_DATA_W-1:0] log0_o;
  output wire [REG_DATA_W-1:0] log1_o;
  output wire [REG_DATA_W-1:0] log2_o;
  output wire ovf_o;
  output wire [FLT_N-1:0] lost_o;
  // Automatic isolation request, one bit per coherent port
  output wire [N_CCP-1:0] iso_set_o;
  // Fault outputs
  output wire irq_fault_o;
  output wire fault_n_o;

  localparam LOG_ADDR_W = 2 * REG_DATA_W;  // HN_FLT_LOG1 and HN_FLT_LOG2 together

  // Base class of each source (doc/registers.rst, Fault sources and classes): all UNCORR
  // except SF_CORR.
  localparam integer BASE_CORR_INT = 1 << FLT_SF_CORR;
  localparam [FLT_N-1:0] BASE_CORR = BASE_CORR_INT[FLT_N-1:0];
  // Sources whose ports name the faulty client, so that a fatal fault of theirs may isolate
  // it. The others name the requester of a request that failed elsewhere.
  localparam integer ISO_SRC_INT = (1 << FLT_CCP_PARITY) + (1 << FLT_CCP_ILLEGAL) +
                                   (1 << FLT_SNP_TMO) + (1 << FLT_CCP_TMO);
  localparam [FLT_N-1:0] ISO_SRC = ISO_SRC_INT[FLT_N-1:0];

  // -------------------------------------------------------------------------
  // Counting events and the source to log
  // -------------------------------------------------------------------------
  wire    [FLT_N-1:0] fc_hit;  // enabled events of this cycle
  wire    [FLT_N-1:0] fc_first;  // lowest-numbered hit, one-hot
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [FLT_N-1:0] fc_above;  // not needed: LOST uses fc_first
  /* verilator lint_on UNUSEDSIGNAL */
  wire                fc_any;
  reg                 fc_log_valid_q;
  wire                fc_log_open;  // the log takes a fault in this cycle
  wire                fc_log_take;
  reg     [FLT_N-1:0] fc_multi;  // bit k: source k has more than one event in this cycle
  wire    [FLT_N-1:0] fc_lost;  // bit k: an event of source k is not logged
  integer             num_m;

  assign fc_hit      = flt_valid_i & cfg_flt_en_i;
  assign fc_any      = |fc_hit;
  assign fc_log_open = !fc_log_valid_q || rg_log_clr_i;
  assign fc_log_take = fc_log_open && fc_any;

  ehn_first_one #(
    .N(FLT_N)
  ) u_first (
    .vec_i  (fc_hit),
    .first_o(fc_first),
    .above_o(fc_above)
  );

  always @* begin
    for (num_m = 0; num_m < FLT_N; num_m = num_m + 1) begin
      fc_multi[num_m] = (flt_num_i[num_m*FLT_NUM_W+1+:FLT_NUM_W-1] != {(FLT_NUM_W - 1) {1'b0}});
    end
  end

  // An event is logged only if the log is open, its source is the one logged and it is the
  // only event of that source in the cycle.
  assign fc_lost = fc_hit & (~fc_first | {FLT_N{!fc_log_open}} | fc_multi);

  // AND-OR select of the logged source's record
  reg     [FLT_SRC_W-1:0] fc_sel_src;
  reg     [    SRC_W-1:0] fc_sel_port;
  reg     [    TRK_W-1:0] fc_sel_trk;
  reg     [FLT_LOC_W-1:0] fc_sel_loc;
  reg     [   LINE_W-1:0] fc_sel_line;
  reg                     fc_sel_corr;
  reg                     fc_sel_fatal;
  integer                 src_m;

  always @* begin
    fc_sel_src   = {FLT_SRC_W{1'b0}};
    fc_sel_port  = {SRC_W{1'b0}};
    fc_sel_trk   = {TRK_W{1'b0}};
    fc_sel_loc   = {FLT_LOC_W{1'b0}};
    fc_sel_line  = {LINE_W{1'b0}};
    fc_sel_corr  = 1'b0;
    fc_sel_fatal = 1'b0;
    for (src_m = 0; src_m < FLT_N; src_m = src_m + 1) begin
      fc_sel_src = fc_sel_src | ({FLT_SRC_W{fc_first[src_m]}} & src_m[FLT_SRC_W-1:0]);
      fc_sel_port = fc_sel_port | ({SRC_W{fc_first[src_m]}} & flt_port_i[src_m*SRC_W+:SRC_W]);
      fc_sel_trk = fc_sel_trk | ({TRK_W{fc_first[src_m]}} & flt_trk_i[src_m*TRK_W+:TRK_W]);
      fc_sel_loc   = fc_sel_loc |
                     ({FLT_LOC_W{fc_first[src_m]}} & flt_loc_i[src_m*FLT_LOC_W+:FLT_LOC_W]);
      fc_sel_line = fc_sel_line | ({LINE_W{fc_first[src_m]}} & flt_line_i[src_m*LINE_W+:LINE_W]);
      fc_sel_corr = fc_sel_corr | (fc_first[src_m] & BASE_CORR[src_m]);
      fc_sel_fatal = fc_sel_fatal | (fc_first[src_m] & cfg_flt_fatal_i[src_m]);
    end
  end

  wire [FLT_CLASS_W-1:0] fc_sel_class;

  assign fc_sel_class = fc_sel_fatal ? FLT_CLASS_FATAL :
                        fc_sel_corr  ? FLT_CLASS_CORR  : FLT_CLASS_UNCORR;

  // -------------------------------------------------------------------------
  // Per-source counts: add the cycle's events, stop at 255; the status clear clears it
  // -------------------------------------------------------------------------
  localparam [FLT_CNT_W-1:0] CNT_MAX = {FLT_CNT_W{1'b1}};

  wire [FLT_N*FLT_CNT_W-1:0] fc_cnt_q;

  genvar src;
  generate
    for (src = 0; src < FLT_N; src = src + 1) begin : g_cnt
      reg  [FLT_CNT_W-1:0] cnt_q;
      reg  [FLT_CNT_W-1:0] cnt_d;
      wire [FLT_CNT_W-1:0] base;  // the count this cycle's events add to
      wire [  FLT_CNT_W:0] sum;
      wire [FLT_CNT_W-1:0] add;

      assign base = rg_status_clr_i[src] ? {FLT_CNT_W{1'b0}} : cnt_q;
      assign add  = fc_hit[src] ?
                    {{(FLT_CNT_W - FLT_NUM_W) {1'b0}}, flt_num_i[src*FLT_NUM_W+:FLT_NUM_W]} :
                    {FLT_CNT_W{1'b0}};
      assign sum = {1'b0, base} + {1'b0, add};

      always @* begin
        cnt_d = sum[FLT_CNT_W] ? CNT_MAX : sum[FLT_CNT_W-1:0];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q <= {FLT_CNT_W{1'b0}};
        end else begin
          cnt_q <= cnt_d;
        end
      end

      assign fc_cnt_q[src*FLT_CNT_W+:FLT_CNT_W] = cnt_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Status, overflow, lost and log registers
  // -------------------------------------------------------------------------
  reg  [      FLT_N-1:0] fc_status_q;
  wire [      FLT_N-1:0] fc_status_d;
  reg                    fc_ovf_q;
  wire                   fc_ovf_d;
  reg  [      FLT_N-1:0] fc_lost_q;
  wire [      FLT_N-1:0] fc_lost_d;
  wire                   fc_log_valid_d;
  reg  [FLT_CLASS_W-1:0] fc_log_class_q;
  reg  [  FLT_SRC_W-1:0] fc_log_src_q;
  reg  [      SRC_W-1:0] fc_log_port_q;
  reg  [      TRK_W-1:0] fc_log_trk_q;
  reg  [  FLT_LOC_W-1:0] fc_log_loc_q;
  reg  [     LINE_W-1:0] fc_log_line_q;

  // Set wins over a clear in the same cycle, so no event is lost.
  assign fc_status_d    = (fc_status_q & ~rg_status_clr_i) | fc_hit;
  assign fc_lost_d      = (fc_lost_q & ~rg_lost_clr_i) | fc_lost;
  assign fc_ovf_d       = (fc_ovf_q && !rg_ovf_clr_i) || (|fc_lost);
  assign fc_log_valid_d = fc_log_take || (fc_log_valid_q && !rg_log_clr_i);

  // The log fields are reset so that software reads zero before the first fault.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_status_q    <= {FLT_N{1'b0}};
      fc_ovf_q       <= 1'b0;
      fc_lost_q      <= {FLT_N{1'b0}};
      fc_log_valid_q <= 1'b0;
    end else begin
      fc_status_q    <= fc_status_d;
      fc_ovf_q       <= fc_ovf_d;
      fc_lost_q      <= fc_lost_d;
      fc_log_valid_q <= fc_log_valid_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_log_class_q <= FLT_CLASS_CORR;
      fc_log_src_q   <= {FLT_SRC_W{1'b0}};
      fc_log_port_q  <= {SRC_W{1'b0}};
      fc_log_trk_q   <= {TRK_W{1'b0}};
      fc_log_loc_q   <= {FLT_LOC_W{1'b0}};
      fc_log_line_q  <= {LINE_W{1'b0}};
    end else if (fc_log_take) begin
      fc_log_class_q <= fc_sel_class;
      fc_log_src_q   <= fc_sel_src;
      fc_log_port_q  <= fc_sel_port;
      fc_log_trk_q   <= fc_sel_trk;
      fc_log_loc_q   <= fc_sel_loc;
      fc_log_line_q  <= fc_sel_line;
    end
  end

  // -------------------------------------------------------------------------
  // Automatic isolation: every coherent port named by an enabled fatal event of an ISO source
  // -------------------------------------------------------------------------
  reg     [N_CCP-1:0] fc_iso_set;
  integer             iso_s;

  always @* begin
    fc_iso_set = {N_CCP{1'b0}};
    for (iso_s = 0; iso_s < FLT_N; iso_s = iso_s + 1) begin
      fc_iso_set = fc_iso_set |
                   ({N_CCP{fc_hit[iso_s] & cfg_flt_fatal_i[iso_s] & ISO_SRC[iso_s]}} &
                    flt_ports_i[iso_s*N_CCP+:N_CCP]);
    end
  end

  assign iso_set_o = cfg_iso_auto_i ? fc_iso_set : {N_CCP{1'b0}};

  // -------------------------------------------------------------------------
  // Fault outputs, registered from the status
  // -------------------------------------------------------------------------
  reg  fc_irq_q;
  reg  fc_fault_n_q;
  wire fc_irq_d;
  wire fc_fault_n_d;

  assign fc_irq_d     = |fc_status_q;
  assign fc_fault_n_d = ~|(fc_status_q & cfg_flt_fatal_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_irq_q     <= 1'b0;
      fc_fault_n_q <= 1'b1;
    end else begin
      fc_irq_q     <= fc_irq_d;
      fc_fault_n_q <= fc_fault_n_d;
    end
  end

  // -------------------------------------------------------------------------
  // Register views
  // -------------------------------------------------------------------------
  reg  [REG_DATA_W-1:0] fc_log0;
  wire [LOG_ADDR_W-1:0] fc_log_addr;  // byte address of the line, zero-extended

  always @* begin
    fc_log0                                     = {REG_DATA_W{1'b0}};
    fc_log0[HN_FLT_LOG0_CLASS_LSB+:FLT_CLASS_W] = fc_log_class_q;
    fc_log0[HN_FLT_LOG0_SRC_LSB+:FLT_SRC_W]     = fc_log_src_q;
    fc_log0[HN_FLT_LOG0_PORT_LSB+:SRC_W]        = fc_log_port_q;
    fc_log0[HN_FLT_LOG0_TRK_LSB+:TRK_W]         = fc_log_trk_q;
    fc_log0[HN_FLT_LOG0_WAY_LSB+:FLT_WAY_W]     = fc_log_loc_q[FLT_WAY_W-1:0];
    fc_log0[HN_FLT_LOG0_ASET_B]                 = fc_log_loc_q[FLT_WAY_W];
    fc_log0[HN_FLT_LOG0_VALID_B]                = fc_log_valid_q;
  end

  assign fc_log_addr = {{(LOG_ADDR_W - PA_W) {1'b0}}, fc_log_line_q, {EHN_LINE_OFF_W{1'b0}}};

  assign status_o    = fc_status_q;
  assign cnt_o       = fc_cnt_q;
  assign log0_o      = fc_log0;
  assign log1_o      = fc_log_addr[REG_DATA_W-1:0];
  assign log2_o      = fc_log_addr[LOG_ADDR_W-1:REG_DATA_W];
  assign ovf_o       = fc_ovf_q;
  assign lost_o      = fc_lost_q;
  assign irq_fault_o = fc_irq_q;
  assign fault_n_o   = fc_fault_n_q;

endmodule
