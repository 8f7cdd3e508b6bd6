// ehn_regs_core: register file of the register block (core clock domain).
// An access arrives on req_* (from the crossing): cycle 1 captures it, cycle 2 decodes it,
// applies a write (PSTRB per byte) and offers {err, rdata} on rsp_* (the crossing takes it in
// that cycle). Error (nothing changes): an address not in the map, HN_PORTCFGn with n >= N_CCP,
// a write to a read-only register, a write of PROTO 3, a write that would change HN_MODE.PROTO
// or an HN_PORTCFGn.CLASS while HN_CTRL.EN is 1 or HN_STATUS.IDLE is 0, a write of an
// HN_ERRINJ.SEL not in the map or of CCP_PAR with PORT >= N_CCP, a write of HN_ISO_CLR
// while the isolation sweep runs, and of HN_SF_CLR naming a set or way the filter lacks.
// HN_FLT_STATUS, HN_FLT_LOG0-2, HN_FLT_OVF, HN_FLT_CNTn,
// HN_ERRINJ and HN_ISO are kept by the safety manager: reads take its views (sm_*_i), writes go
// to it as decode-cycle pulses with byte-masked values (rg_*_o). cfg_* are the configuration
// registers themselves. Everything here resets with rst_n only.
// Handshakes: valid/ready on req_* and rsp_*; one access at a time.

module ehn_regs_core (
  clk,
  rst_n,
  req_valid_i,
  req_ready_o,
  req_data_i,
  rsp_valid_o,
  rsp_ready_i,
  rsp_data_o,
  cfg_en_o,
  cfg_proto_o,
  cfg_port_class_o,
  cfg_port_weight_o,
  cfg_tmo_snp_o,
  cfg_tmo_req_o,
  cfg_tmo_mem_o,
  cfg_tmo_ing_o,
  cfg_flt_en_o,
  cfg_flt_fatal_o,
  cfg_iso_auto_o,
  st_idle_i,
  st_sweep_busy_i,
  st_sweep_left_i,
  st_crd_busy_i,
  rg_status_clr_o,
  rg_ovf_clr_o,
  rg_lost_clr_o,
  rg_log_clr_o,
  rg_errinj_wr_o,
  rg_errinj_sel_o,
  rg_errinj_port_o,
  cfg_errinj_kind_o,
  cfg_errinj1_o,
  rg_iso_set_o,
  rg_iso_clr_o,
  rg_port_srst_o,
  rg_sf_clr_o,
  rg_sf_clr_set_o,
  rg_sf_clr_way_o,
  st_sf_clr_busy_i,
  sm_status_i,
  sm_log0_i,
  sm_log1_i,
  sm_log2_i,
  sm_ovf_i,
  sm_lost_i,
  sm_cnt_i,
  sm_errinj_sel_i,
  sm_errinj_port_i,
  sm_iso_i
);

  parameter N_CCP = 8;  // coherent ports
  parameter N_IOP = 4;  // I/O ports
  parameter N_MEM = 2;  // memory ports
  parameter TRK_DEPTH = 128;  // tracker entries
  parameter SF_SETS = 2048;  // snoop-filter sets
  parameter SF_WAYS = 16;  // snoop-filter ways
  parameter IOP_DATA_W = 128;  // I/O port data width
  parameter PA_W = 40;  // physical address width
  parameter [N_CCP-1:0] CCP_RC_MASK = {N_CCP{1'b0}};  // reset CLASS of each port

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STRB_W = REG_DATA_W / 8;
  localparam REQ_W = 1 + REG_ADDR_W + REG_DATA_W + STRB_W;  // {write, addr, wdata, strb}
  localparam RSP_W = 1 + REG_DATA_W;  // {err, rdata}
  localparam NIDX_W = 4;  // HN_PORTCFGn index, n < 16
  localparam [PROTO_W-1:0] PROTO_RSVD = 2'd3;  // reserved HN_MODE.PROTO code, refused
  localparam integer N_CCP_I = N_CCP;
  localparam [NIDX_W:0] N_CCP_C = N_CCP_I[NIDX_W:0];

  // Read-only identification values from the parameters
  localparam integer INFO0_INT = N_CCP + (N_IOP << 8) + (N_MEM << 16) + ($clog2(TRK_DEPTH) << 24);
  localparam integer INFO1_INT = $clog2(
      SF_SETS
  ) + (SF_WAYS << 8) + ((IOP_DATA_W / 8) << 16) + (PA_W << 24);
  localparam [REG_DATA_W-1:0] HN_CFG_INFO0_VALUE = INFO0_INT[REG_DATA_W-1:0];
  localparam [REG_DATA_W-1:0] HN_CFG_INFO1_VALUE = INFO1_INT[REG_DATA_W-1:0];
  // HN_FLT_FATAL reset: SF_UNCORR, DIR_STATE and DIR_TAG (doc/registers.rst)
  localparam [FLT_N-1:0] FLT_FATAL_RST = HN_FLT_FATAL_RST[FLT_N-1:0];
  // HN_FLT_CNTn window: 0x070 to 0x07C, PADDR[11:4] = 8'h07
  localparam [REG_ADDR_W-5:0] FLT_CNT_WIN = HN_FLT_CNT0[REG_ADDR_W-1:4];
  localparam CNT_IDX_W = 2;  // HN_FLT_CNTn index, n < 4
  localparam CNT_ALL_W = FLT_CNT_REGS * REG_DATA_W;  // counts of all 16 source positions
  // HN_PORTCFGn window: 0x100 to 0x13C, PADDR[11:6] = 6'b000100
  localparam [REG_ADDR_W-7:0] PORTCFG_WIN = HN_PORTCFG0[REG_ADDR_W-1:6];

  // Access states
  localparam CR_ST_W = 1;
  localparam [CR_ST_W-1:0] CR_IDLE = 1'd0;  // ready for a request
  localparam [CR_ST_W-1:0] CR_EXEC = 1'd1;  // decode, write, response offered

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Request from the APB domain
  input wire req_valid_i;
  output wire req_ready_o;
  input wire [REQ_W-1:0] req_data_i;
  // Response to the APB domain
  output wire rsp_valid_o;
  input wire rsp_ready_i;
  output wire [RSP_W-1:0] rsp_data_o;
  // Configuration outputs (registers)
  output wire cfg_en_o;
  output wire [PROTO_W-1:0] cfg_proto_o;
  output wire [N_CCP-1:0] cfg_port_class_o;
  output wire [N_CCP*PORT_WEIGHT_W-1:0] cfg_port_weight_o;
  output wire [REG_DATA_W-1:0] cfg_tmo_snp_o;
  output wire [REG_DATA_W-1:0] cfg_tmo_req_o;
  output wire [REG_DATA_W-1:0] cfg_tmo_mem_o;
  output wire [TMO_ING_W-1:0] cfg_tmo_ing_o;  // HN_TMO_ING.PERIOD
  output wire [FLT_N-1:0] cfg_flt_en_o;
  output wire [FLT_N-1:0] cfg_flt_fatal_o;
  output wire cfg_iso_auto_o;
  // Status: unit occupancy (bit i = HN_STATUS bit i + 1, 1 = idle), isolation sweep, credits
  input wire [HN_STATUS_UNITS_W-1:0] st_idle_i;
  input wire st_sweep_busy_i;
  input wire [SWEEP_LEFT_W-1:0] st_sweep_left_i;
  input wire [N_CCP-1:0] st_crd_busy_i;
  // Writes to the safety manager's registers (decode-cycle pulses)
  output wire [FLT_N-1:0] rg_status_clr_o;  // HN_FLT_STATUS bits written with 1
  output wire rg_ovf_clr_o;  // HN_FLT_OVF.OVF written with 1
  output wire [FLT_N-1:0] rg_lost_clr_o;  // HN_FLT_OVF.LOST bits written with 1
  output wire rg_log_clr_o;  // HN_FLT_OVF.CLR_LOG written with 1
  output wire rg_errinj_wr_o;  // HN_ERRINJ written: new SEL and PORT
  output wire [ERRINJ_SEL_W-1:0] rg_errinj_sel_o;
  output wire [ERRINJ_PORT_W-1:0] rg_errinj_port_o;
  output wire [ERRINJ_KIND_W-1:0] cfg_errinj_kind_o;  // HN_ERRINJ.KIND (kept here)
  output wire [REG_DATA_W-1:0] cfg_errinj1_o;  // HN_ERRINJ1 (kept here)
  output wire [N_CCP-1:0] rg_iso_set_o;  // HN_ISO bits written with 1
  output wire [N_CCP-1:0] rg_iso_clr_o;  // HN_ISO_CLR bits written with 1
  output wire [N_CCP-1:0] rg_port_srst_o;  // HN_PORTRST bits written with 1 (pulse)
  // HN_SF_CLR written (pulse) with its SET and WAY; BUSY from the snoop filter
  output wire rg_sf_clr_o;
  output wire [SF_CLR_SET_W-1:0] rg_sf_clr_set_o;
  output wire [SF_CLR_WAY_W-1:0] rg_sf_clr_way_o;
  input wire st_sf_clr_busy_i;
  // Views of the safety manager's registers
  input wire [FLT_N-1:0] sm_status_i;
  input wire [REG_DATA_W-1:0] sm_log0_i;
  input wire [REG_DATA_W-1:0] sm_log1_i;
  input wire [REG_DATA_W-1:0] sm_log2_i;
  input wire sm_ovf_i;
  input wire [FLT_N-1:0] sm_lost_i;
  input wire [FLT_N*FLT_CNT_W-1:0] sm_cnt_i;
  input wire [ERRINJ_SEL_W-1:0] sm_errinj_sel_i;
  input wire [ERRINJ_PORT_W-1:0] sm_errinj_port_i;
  input wire [N_CCP-1:0] sm_iso_i;

  // -------------------------------------------------------------------------
  // Access sequencing
  // -------------------------------------------------------------------------
  reg  [CR_ST_W-1:0] cr_state_q;
  reg  [CR_ST_W-1:0] cr_state_d;
  reg  [  REQ_W-1:0] cr_req_q;
  wire               cr_req_take;
  wire               cr_exec;

  assign req_ready_o = (cr_state_q == CR_IDLE);
  assign cr_req_take = req_valid_i && req_ready_o;
  assign cr_exec     = (cr_state_q == CR_EXEC);
  assign rsp_valid_o = cr_exec;

  // The crossing waits for the response from its take, so it is taken in the EXEC cycle; the
  // register writes below happen only in that cycle (rq_we), once per access.
  always @* begin
    cr_state_d = cr_state_q;
    case (cr_state_q)
      CR_IDLE: begin
        if (req_valid_i) begin
          cr_state_d = CR_EXEC;
        end
      end
      default: begin
        // CR_EXEC
        if (rsp_ready_i) begin
          cr_state_d = CR_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_state_q <= CR_IDLE;
    end else begin
      cr_state_q <= cr_state_d;
    end
  end

  always @(posedge clk) begin
    if (cr_req_take) begin
      cr_req_q <= req_data_i;
    end
  end

  // -------------------------------------------------------------------------
  // Decode of the captured access
  // -------------------------------------------------------------------------
  wire                  rq_write;
  wire [REG_ADDR_W-1:0] rq_addr;
  wire [REG_DATA_W-1:0] rq_wdata;
  wire [    STRB_W-1:0] rq_strb;
  wire [REG_DATA_W-1:0] rq_bmask;  // PSTRB expanded to bits
  wire [    NIDX_W-1:0] rq_port;  // HN_PORTCFGn index
  wire                  a_id;
  wire                  a_info0;
  wire                  a_info1;
  wire                  a_ctrl;
  wire                  a_mode;
  wire                  a_status;
  wire                  a_tmo_snp;
  wire                  a_tmo_req;
  wire                  a_tmo_mem;
  wire                  a_flt_en;
  wire                  a_flt_status;
  wire                  a_flt_fatal;
  wire                  a_log0;
  wire                  a_log1;
  wire                  a_log2;
  wire                  a_ovf;
  wire                  a_errinj;
  wire                  a_errinj1;
  wire                  a_iso;
  wire                  a_crd;
  wire                  a_iso_clr;
  wire                  a_tmo_ing;
  wire                  a_portrst;
  wire                  a_sf_clr;
  wire                  a_iso_sweep;
  wire                  a_cnt;
  wire [ CNT_IDX_W-1:0] rq_cnt_idx;  // HN_FLT_CNTn index
  wire                  a_portcfg;
  wire                  a_known;
  wire                  a_ro;
  wire                  rq_err;
  wire                  rq_we;
  wire                  rq_refused;  // a write the mode and class rules refuse

  assign {rq_write, rq_addr, rq_wdata, rq_strb} = cr_req_q;
  assign rq_bmask = {{8{rq_strb[3]}}, {8{rq_strb[2]}}, {8{rq_strb[1]}}, {8{rq_strb[0]}}};
  assign rq_port = rq_addr[NIDX_W+1:2];

  assign a_id = (rq_addr == HN_ID);
  assign a_info0 = (rq_addr == HN_CFG_INFO0);
  assign a_info1 = (rq_addr == HN_CFG_INFO1);
  assign a_ctrl = (rq_addr == HN_CTRL);
  assign a_mode = (rq_addr == HN_MODE);
  assign a_status = (rq_addr == HN_STATUS);
  assign a_tmo_snp = (rq_addr == HN_TMO_SNP);
  assign a_tmo_req = (rq_addr == HN_TMO_REQ);
  assign a_tmo_mem = (rq_addr == HN_TMO_MEM);
  assign a_flt_en = (rq_addr == HN_FLT_EN);
  assign a_flt_status = (rq_addr == HN_FLT_STATUS);
  assign a_flt_fatal = (rq_addr == HN_FLT_FATAL);
  assign a_portcfg    = (rq_addr[REG_ADDR_W-1:6] == PORTCFG_WIN) && (rq_addr[1:0] == 2'b00) &&
                        ({1'b0, rq_port} < N_CCP_C);
  assign a_log0 = (rq_addr == HN_FLT_LOG0);
  assign a_log1 = (rq_addr == HN_FLT_LOG1);
  assign a_log2 = (rq_addr == HN_FLT_LOG2);
  assign a_ovf = (rq_addr == HN_FLT_OVF);
  assign a_errinj = (rq_addr == HN_ERRINJ);
  assign a_errinj1 = (rq_addr == HN_ERRINJ1);
  assign a_iso = (rq_addr == HN_ISO);
  assign a_crd = (rq_addr == HN_CRD_STATUS);
  assign a_iso_clr = (rq_addr == HN_ISO_CLR);
  assign a_tmo_ing = (rq_addr == HN_TMO_ING);
  assign a_portrst = (rq_addr == HN_PORTRST);
  assign a_sf_clr = (rq_addr == HN_SF_CLR);
  assign a_iso_sweep = (rq_addr == HN_ISO_SWEEP);
  assign a_cnt = (rq_addr[REG_ADDR_W-1:4] == FLT_CNT_WIN) && (rq_addr[1:0] == 2'b00);
  assign rq_cnt_idx = rq_addr[CNT_IDX_W+1:2];
  assign a_known = a_id | a_info0 | a_info1 | a_ctrl | a_mode | a_status | a_tmo_snp |
                   a_tmo_req | a_tmo_mem | a_flt_en | a_flt_status | a_flt_fatal | a_log0 |
                   a_log1 | a_log2 | a_ovf | a_errinj | a_iso | a_portcfg | a_crd | a_iso_clr |
                   a_iso_sweep | a_cnt | a_tmo_ing | a_portrst | a_sf_clr | a_errinj1;
  assign a_ro = a_id | a_info0 | a_info1 | a_status | a_log0 | a_log1 | a_log2 | a_crd |
                a_iso_sweep | a_cnt;
  assign rq_err = !a_known || (rq_write && a_ro) || rq_refused;
  assign rq_we = cr_exec && rq_write && !rq_err;

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  reg                     ctrl_en_q;
  reg                     ctrl_en_d;
  reg                     ctrl_iso_auto_q;
  reg                     ctrl_iso_auto_d;
  reg [      PROTO_W-1:0] mode_proto_q;
  reg [      PROTO_W-1:0] mode_proto_d;
  reg [   REG_DATA_W-1:0] tmo_snp_q;
  reg [   REG_DATA_W-1:0] tmo_snp_d;
  reg [   REG_DATA_W-1:0] tmo_req_q;
  reg [   REG_DATA_W-1:0] tmo_req_d;
  reg [   REG_DATA_W-1:0] tmo_mem_q;
  reg [   REG_DATA_W-1:0] tmo_mem_d;
  reg [    TMO_ING_W-1:0] tmo_ing_q;
  reg [    TMO_ING_W-1:0] tmo_ing_d;
  reg [ERRINJ_KIND_W-1:0] errinj_kind_q;
  reg [ERRINJ_KIND_W-1:0] errinj_kind_d;
  reg [   REG_DATA_W-1:0] errinj1_q;
  reg [   REG_DATA_W-1:0] errinj1_d;
  reg [        FLT_N-1:0] flt_en_q;
  reg [        FLT_N-1:0] flt_en_d;
  reg [        FLT_N-1:0] flt_fatal_q;
  reg [        FLT_N-1:0] flt_fatal_d;
  reg [   REG_DATA_W-1:0] view_ctrl;
  reg [   REG_DATA_W-1:0] view_mode;
  reg [   REG_DATA_W-1:0] view_flt_en;
  reg [   REG_DATA_W-1:0] view_flt_status;
  reg [   REG_DATA_W-1:0] view_flt_fatal;
  reg [   REG_DATA_W-1:0] view_ovf;
  reg [   REG_DATA_W-1:0] view_errinj;
  reg [   REG_DATA_W-1:0] view_iso;
  reg [   REG_DATA_W-1:0] view_crd;
  reg [   REG_DATA_W-1:0] view_sweep;

  // 32-bit views of the narrow registers (unused bits read as zero)
  always @* begin
    view_ctrl                                       = {REG_DATA_W{1'b0}};
    view_mode                                       = {REG_DATA_W{1'b0}};
    view_flt_en                                     = {REG_DATA_W{1'b0}};
    view_flt_status                                 = {REG_DATA_W{1'b0}};
    view_flt_fatal                                  = {REG_DATA_W{1'b0}};
    view_ovf                                        = {REG_DATA_W{1'b0}};
    view_errinj                                     = {REG_DATA_W{1'b0}};
    view_iso                                        = {REG_DATA_W{1'b0}};
    view_crd                                        = {REG_DATA_W{1'b0}};
    view_sweep                                      = {REG_DATA_W{1'b0}};
    view_ctrl[HN_CTRL_EN_B]                         = ctrl_en_q;
    view_ctrl[HN_CTRL_ISO_AUTO_B]                   = ctrl_iso_auto_q;
    view_mode[HN_MODE_PROTO_LSB+:PROTO_W]           = mode_proto_q;
    view_flt_en[FLT_N-1:0]                          = flt_en_q;
    view_flt_status[FLT_N-1:0]                      = sm_status_i;
    view_flt_fatal[FLT_N-1:0]                       = flt_fatal_q;
    view_ovf[HN_FLT_OVF_OVF_B]                      = sm_ovf_i;
    view_ovf[HN_FLT_OVF_LOST_LSB+:FLT_N]            = sm_lost_i;
    view_errinj[HN_ERRINJ_SEL_LSB+:ERRINJ_SEL_W]    = sm_errinj_sel_i;
    view_errinj[HN_ERRINJ_PORT_LSB+:ERRINJ_PORT_W]  = sm_errinj_port_i;
    view_errinj[HN_ERRINJ_KIND_LSB+:ERRINJ_KIND_W]  = errinj_kind_q;
    view_iso[N_CCP-1:0]                             = sm_iso_i;
    view_crd[N_CCP-1:0]                             = st_crd_busy_i;
    view_sweep[HN_ISO_SWEEP_BUSY_B]                 = st_sweep_busy_i;
    view_sweep[HN_ISO_SWEEP_LEFT_LSB+:SWEEP_LEFT_W] = st_sweep_left_i;
  end

  // HN_FLT_CNTn: the counts of all 16 source positions (zero from FLT_N on), one register
  // chosen by a one-hot AND-OR on the index.
  wire    [ CNT_ALL_W-1:0] cnt_all;
  reg     [REG_DATA_W-1:0] view_cnt;
  integer                  cnt_m;

  assign cnt_all = {{(CNT_ALL_W - FLT_N * FLT_CNT_W) {1'b0}}, sm_cnt_i};

  always @* begin
    view_cnt = {REG_DATA_W{1'b0}};
    for (cnt_m = 0; cnt_m < FLT_CNT_REGS; cnt_m = cnt_m + 1) begin
      view_cnt = view_cnt | ({REG_DATA_W{rq_cnt_idx == cnt_m[CNT_IDX_W-1:0]}} &
                             cnt_all[cnt_m*REG_DATA_W+:REG_DATA_W]);
    end
  end

  // HN_STATUS.IDLE: every unit idle and no isolation sweep running
  wire st_all_idle;

  assign st_all_idle = (&st_idle_i) && !st_sweep_busy_i;

  // Mode and class are fixed while requests may be in flight: a write that would change
  // PROTO or a port's CLASS while HN_CTRL.EN is 1 or the tracker holds an entry is refused,
  // and so is PROTO 3 (reserved). A write that leaves them unchanged (e.g. a WEIGHT update)
  // is taken.
  wire               cfg_locked;
  wire [PROTO_W-1:0] mode_wr_proto;  // PROTO after the byte-masked write
  wire               mode_refused;
  wire               class_refused;
  wire [  N_CCP-1:0] pc_class_change;  // per port: the write would change CLASS

  assign cfg_locked = ctrl_en_q || !st_all_idle;
  assign mode_wr_proto = (mode_proto_q & ~rq_bmask[HN_MODE_PROTO_LSB+:PROTO_W]) |
                         (rq_wdata[HN_MODE_PROTO_LSB+:PROTO_W] &
                          rq_bmask[HN_MODE_PROTO_LSB+:PROTO_W]);
  assign mode_refused = a_mode &&
                        ((mode_wr_proto == PROTO_RSVD) ||
                         (cfg_locked && (mode_wr_proto != mode_proto_q)));
  assign class_refused = a_portcfg && cfg_locked && |pc_class_change;

  // HN_ERRINJ: SEL must name an injection of the map, and CCP_PAR a built port.
  wire [ ERRINJ_SEL_W-1:0] errinj_wr_sel;  // SEL after the byte-masked write
  wire [ERRINJ_PORT_W-1:0] errinj_wr_port;  // PORT after the byte-masked write
  wire                     errinj_refused;

  assign errinj_wr_sel = (sm_errinj_sel_i & ~rq_bmask[HN_ERRINJ_SEL_LSB+:ERRINJ_SEL_W]) |
                         (rq_wdata[HN_ERRINJ_SEL_LSB+:ERRINJ_SEL_W] &
                          rq_bmask[HN_ERRINJ_SEL_LSB+:ERRINJ_SEL_W]);
  assign errinj_wr_port = (sm_errinj_port_i & ~rq_bmask[HN_ERRINJ_PORT_LSB+:ERRINJ_PORT_W]) |
                          (rq_wdata[HN_ERRINJ_PORT_LSB+:ERRINJ_PORT_W] &
                           rq_bmask[HN_ERRINJ_PORT_LSB+:ERRINJ_PORT_W]);
  assign errinj_refused = a_errinj &&
                          (((errinj_wr_sel > ERRINJ_TMO) && (errinj_wr_sel < ERRINJ_MEM_RESP)) ||
                           (errinj_wr_sel > ERRINJ_DIR_STATE) ||
                           ((errinj_wr_sel == ERRINJ_CCP_PAR) &&
                            ({1'b0, errinj_wr_port} >= N_CCP_C)));
  // HN_ISO_CLR: no release while the isolation sweep runs (its lines are not yet poisoned).
  wire iso_clr_refused;

  assign iso_clr_refused = a_iso_clr && st_sweep_busy_i;
  // HN_SF_CLR: a set or way the filter does not have is refused (the filter would clear
  // another way: it takes only the low SET_W and WAY_W bits).
  localparam integer SF_SETS_I = SF_SETS;
  localparam integer SF_WAYS_I = SF_WAYS;
  localparam [SF_CLR_SET_W:0] SF_SETS_C = SF_SETS_I[SF_CLR_SET_W:0];
  localparam [SF_CLR_WAY_W:0] SF_WAYS_C = SF_WAYS_I[SF_CLR_WAY_W:0];
  wire [SF_CLR_SET_W-1:0] sf_clr_wr_set;
  wire [SF_CLR_WAY_W-1:0] sf_clr_wr_way;
  wire                    sf_clr_refused;

  assign sf_clr_wr_set = rq_wdata[HN_SF_CLR_SET_LSB+:SF_CLR_SET_W] &
                         rq_bmask[HN_SF_CLR_SET_LSB+:SF_CLR_SET_W];
  assign sf_clr_wr_way = rq_wdata[HN_SF_CLR_WAY_LSB+:SF_CLR_WAY_W] &
                         rq_bmask[HN_SF_CLR_WAY_LSB+:SF_CLR_WAY_W];
  assign sf_clr_refused = a_sf_clr && (({1'b0, sf_clr_wr_set} >= SF_SETS_C) ||
                                       ({1'b0, sf_clr_wr_way} >= SF_WAYS_C));
  assign rq_refused = rq_write && (mode_refused || class_refused || errinj_refused ||
                                   iso_clr_refused || sf_clr_refused);

  // Byte-masked writes go field by field: bits outside a field are never stored.

  always @* begin
    ctrl_en_d = ctrl_en_q;
    if (rq_we && a_ctrl) begin
      ctrl_en_d = rq_bmask[HN_CTRL_EN_B] ? rq_wdata[HN_CTRL_EN_B] : ctrl_en_q;
    end
  end

  always @* begin
    ctrl_iso_auto_d = ctrl_iso_auto_q;
    if (rq_we && a_ctrl && rq_bmask[HN_CTRL_ISO_AUTO_B]) begin
      ctrl_iso_auto_d = rq_wdata[HN_CTRL_ISO_AUTO_B];
    end
  end

  always @* begin
    mode_proto_d = mode_proto_q;
    if (rq_we && a_mode) begin
      mode_proto_d = mode_wr_proto;
    end
  end

  always @* begin
    tmo_snp_d = tmo_snp_q;
    tmo_req_d = tmo_req_q;
    tmo_mem_d = tmo_mem_q;
    if (rq_we && a_tmo_snp) begin
      tmo_snp_d = (tmo_snp_q & ~rq_bmask) | (rq_wdata & rq_bmask);
    end
    if (rq_we && a_tmo_req) begin
      tmo_req_d = (tmo_req_q & ~rq_bmask) | (rq_wdata & rq_bmask);
    end
    if (rq_we && a_tmo_mem) begin
      tmo_mem_d = (tmo_mem_q & ~rq_bmask) | (rq_wdata & rq_bmask);
    end
  end

  always @* begin
    tmo_ing_d = tmo_ing_q;
    if (rq_we && a_tmo_ing) begin
      tmo_ing_d = (tmo_ing_q & ~rq_bmask[TMO_ING_W-1:0]) |
                  (rq_wdata[TMO_ING_W-1:0] & rq_bmask[TMO_ING_W-1:0]);
    end
  end

  // HN_ERRINJ.KIND is written with SEL and PORT (a refused write changes none of them);
  // HN_ERRINJ1 is a plain register.
  always @* begin
    errinj_kind_d = errinj_kind_q;
    errinj1_d     = errinj1_q;
    if (rq_we && a_errinj) begin
      errinj_kind_d = (errinj_kind_q & ~rq_bmask[HN_ERRINJ_KIND_LSB+:ERRINJ_KIND_W]) |
                      (rq_wdata[HN_ERRINJ_KIND_LSB+:ERRINJ_KIND_W] &
                       rq_bmask[HN_ERRINJ_KIND_LSB+:ERRINJ_KIND_W]);
    end
    if (rq_we && a_errinj1) begin
      errinj1_d = (errinj1_q & ~(rq_bmask & HN_ERRINJ1_MASK)) |
                  (rq_wdata & rq_bmask & HN_ERRINJ1_MASK);
    end
  end

  always @* begin
    flt_en_d    = flt_en_q;
    flt_fatal_d = flt_fatal_q;
    if (rq_we && a_flt_en) begin
      flt_en_d = (flt_en_q & ~rq_bmask[FLT_N-1:0]) | (rq_wdata[FLT_N-1:0] & rq_bmask[FLT_N-1:0]);
    end
    if (rq_we && a_flt_fatal) begin
      flt_fatal_d = (flt_fatal_q & ~rq_bmask[FLT_N-1:0]) |
                    (rq_wdata[FLT_N-1:0] & rq_bmask[FLT_N-1:0]);
    end
  end

  // Writes to the safety manager's registers: pulses in the decode cycle, so the register
  // there changes in the next cycle, like the registers of this block.
  wire we_ovf;

  assign we_ovf = rq_we && a_ovf && rq_bmask[HN_FLT_OVF_OVF_B];
  assign rg_status_clr_o = (rq_we && a_flt_status) ? (rq_wdata[FLT_N-1:0] & rq_bmask[FLT_N-1:0])
                                                   : {FLT_N{1'b0}};
  assign rg_ovf_clr_o = we_ovf && rq_wdata[HN_FLT_OVF_OVF_B];
  assign rg_log_clr_o = we_ovf && rq_wdata[HN_FLT_OVF_CLR_LOG_B];
  assign rg_errinj_wr_o = rq_we && a_errinj;
  assign rg_errinj_sel_o = errinj_wr_sel;
  assign rg_errinj_port_o = errinj_wr_port;
  assign rg_lost_clr_o = (rq_we && a_ovf) ? (rq_wdata[HN_FLT_OVF_LOST_LSB+:FLT_N] &
                                              rq_bmask[HN_FLT_OVF_LOST_LSB+:FLT_N])
                                           : {FLT_N{1'b0}};
  assign rg_iso_set_o = (rq_we && a_iso) ? (rq_wdata[N_CCP-1:0] & rq_bmask[N_CCP-1:0])
                                         : {N_CCP{1'b0}};
  assign rg_iso_clr_o = (rq_we && a_iso_clr) ? (rq_wdata[N_CCP-1:0] & rq_bmask[N_CCP-1:0])
                                             : {N_CCP{1'b0}};
  assign rg_port_srst_o = (rq_we && a_portrst) ? (rq_wdata[N_CCP-1:0] & rq_bmask[N_CCP-1:0])
                                               : {N_CCP{1'b0}};
  assign rg_sf_clr_o = rq_we && a_sf_clr;
  assign rg_sf_clr_set_o = sf_clr_wr_set;
  assign rg_sf_clr_way_o = sf_clr_wr_way;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_en_q       <= 1'b0;
      ctrl_iso_auto_q <= 1'b0;
      mode_proto_q    <= PROTO_MESI;
      tmo_snp_q       <= HN_TMO_SNP_RST;
      tmo_req_q       <= HN_TMO_REQ_RST;
      tmo_mem_q       <= HN_TMO_MEM_RST;
      tmo_ing_q       <= HN_TMO_ING_RST;
      errinj_kind_q   <= ERRINJ_KIND_REQ;
      errinj1_q       <= {REG_DATA_W{1'b0}};
      flt_en_q        <= {FLT_N{1'b0}};
      flt_fatal_q     <= FLT_FATAL_RST;
    end else begin
      ctrl_en_q       <= ctrl_en_d;
      ctrl_iso_auto_q <= ctrl_iso_auto_d;
      mode_proto_q    <= mode_proto_d;
      tmo_snp_q       <= tmo_snp_d;
      tmo_req_q       <= tmo_req_d;
      tmo_mem_q       <= tmo_mem_d;
      tmo_ing_q       <= tmo_ing_d;
      errinj_kind_q   <= errinj_kind_d;
      errinj1_q       <= errinj1_d;
      flt_en_q        <= flt_en_d;
      flt_fatal_q     <= flt_fatal_d;
    end
  end

  // HN_PORTCFGn, one register per coherent port
  wire [N_CCP*REG_DATA_W-1:0] pc_view;

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_portcfg
      localparam [NIDX_W-1:0] PORT_IDX = port;
      reg                      class_q;
      reg                      class_d;
      reg  [PORT_WEIGHT_W-1:0] weight_q;
      reg  [PORT_WEIGHT_W-1:0] weight_d;
      reg  [   REG_DATA_W-1:0] view;
      wire                     sel;

      assign sel = rq_we && a_portcfg && (rq_port == PORT_IDX);
      assign pc_class_change[port] = (rq_port == PORT_IDX) && rq_bmask[HN_PORTCFG_CLASS_B] &&
                                     (rq_wdata[HN_PORTCFG_CLASS_B] != class_q);

      always @* begin
        view                                       = {REG_DATA_W{1'b0}};
        view[HN_PORTCFG_CLASS_B]                   = class_q;
        view[HN_PORTCFG_WEIGHT_LSB+:PORT_WEIGHT_W] = weight_q;
      end

      always @* begin
        class_d  = class_q;
        weight_d = weight_q;
        if (sel && rq_bmask[HN_PORTCFG_CLASS_B]) begin
          class_d = rq_wdata[HN_PORTCFG_CLASS_B];
        end
        if (sel && rq_bmask[HN_PORTCFG_WEIGHT_LSB]) begin
          weight_d = rq_wdata[HN_PORTCFG_WEIGHT_LSB+:PORT_WEIGHT_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          class_q  <= CCP_RC_MASK[port];
          weight_q <= PORT_WEIGHT_RST;
        end else begin
          class_q  <= class_d;
          weight_q <= weight_d;
        end
      end

      assign pc_view[port*REG_DATA_W+:REG_DATA_W]                 = view;
      assign cfg_port_class_o[port]                               = class_q;
      assign cfg_port_weight_o[port*PORT_WEIGHT_W+:PORT_WEIGHT_W] = weight_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Read data and response register (written in the decode cycle)
  // -------------------------------------------------------------------------
  reg     [REG_DATA_W-1:0] rd_data;
  reg     [REG_DATA_W-1:0] rd_status;
  integer                  port_m;

  always @* begin
    rd_status                                         = {REG_DATA_W{1'b0}};
    rd_status[HN_STATUS_IDLE_B]                       = st_all_idle;
    rd_status[HN_STATUS_UNITS_LSB+:HN_STATUS_UNITS_W] = st_idle_i;
    rd_status[HN_STATUS_SWEEP_BUSY_B]                 = st_sweep_busy_i;
  end

  always @* begin
    rd_data = {REG_DATA_W{1'b0}};
    if (a_id) begin
      rd_data = rd_data | HN_ID_VALUE;
    end
    if (a_info0) begin
      rd_data = rd_data | HN_CFG_INFO0_VALUE;
    end
    if (a_info1) begin
      rd_data = rd_data | HN_CFG_INFO1_VALUE;
    end
    if (a_ctrl) begin
      rd_data = rd_data | view_ctrl;
    end
    if (a_mode) begin
      rd_data = rd_data | view_mode;
    end
    if (a_status) begin
      rd_data = rd_data | rd_status;
    end
    if (a_tmo_snp) begin
      rd_data = rd_data | tmo_snp_q;
    end
    if (a_tmo_req) begin
      rd_data = rd_data | tmo_req_q;
    end
    if (a_tmo_mem) begin
      rd_data = rd_data | tmo_mem_q;
    end
    if (a_tmo_ing) begin
      rd_data[TMO_ING_W-1:0] = rd_data[TMO_ING_W-1:0] | tmo_ing_q;
    end
    if (a_sf_clr) begin
      rd_data[HN_SF_CLR_BUSY_B] = st_sf_clr_busy_i;
    end
    if (a_flt_en) begin
      rd_data = rd_data | view_flt_en;
    end
    if (a_flt_status) begin
      rd_data = rd_data | view_flt_status;
    end
    if (a_flt_fatal) begin
      rd_data = rd_data | view_flt_fatal;
    end
    if (a_log0) begin
      rd_data = rd_data | sm_log0_i;
    end
    if (a_log1) begin
      rd_data = rd_data | sm_log1_i;
    end
    if (a_log2) begin
      rd_data = rd_data | sm_log2_i;
    end
    if (a_ovf) begin
      rd_data = rd_data | view_ovf;
    end
    if (a_errinj) begin
      rd_data = rd_data | view_errinj;
    end
    if (a_errinj1) begin
      rd_data = rd_data | errinj1_q;
    end
    if (a_iso) begin
      rd_data = rd_data | view_iso;
    end
    if (a_crd) begin
      rd_data = rd_data | view_crd;
    end
    if (a_iso_sweep) begin
      rd_data = rd_data | view_sweep;
    end
    if (a_cnt) begin
      rd_data = rd_data | view_cnt;
    end
    for (port_m = 0; port_m < N_CCP; port_m = port_m + 1) begin
      if (a_portcfg && (rq_port == port_m[NIDX_W-1:0])) begin
        rd_data = rd_data | pc_view[port_m*REG_DATA_W+:REG_DATA_W];
      end
    end
    // Writes and errors return zero.
    if (rq_write || rq_err) begin
      rd_data = {REG_DATA_W{1'b0}};
    end
  end

  // The response goes to the crossing's response register in the decode cycle.
  assign rsp_data_o        = {rq_err, rd_data};

  assign cfg_en_o          = ctrl_en_q;
  assign cfg_proto_o       = mode_proto_q;
  assign cfg_tmo_snp_o     = tmo_snp_q;
  assign cfg_tmo_req_o     = tmo_req_q;
  assign cfg_tmo_mem_o     = tmo_mem_q;
  assign cfg_tmo_ing_o     = tmo_ing_q;
  assign cfg_flt_en_o      = flt_en_q;
  assign cfg_flt_fatal_o   = flt_fatal_q;
  assign cfg_iso_auto_o    = ctrl_iso_auto_q;
  assign cfg_errinj_kind_o = errinj_kind_q;
  assign cfg_errinj1_o     = errinj1_q;

endmodule
