// ehn_sm_ctl: error-injection (HN_ERRINJ, HN_ERRINJ1) and port-isolation (HN_ISO) controls.
// HN_ERRINJ: a register write sets SEL and PORT; the selected injection is offered as a
// level (inj_*_o) until its receiver reports it applied (inj_*_done_i), and SEL returns to
// NONE in the next cycle; a write in that cycle wins. The way, word, link, kind and entry come
// from HN_ERRINJ1 and HN_ERRINJ.KIND (cfg_errinj1_i, cfg_errinj_kind_i, register-block
// registers). A selection that names a port, way or entry the build lacks, or a reserved
// code, raises no level, so it is never applied and SEL stays until software writes NONE.
// HN_ISO: a software write of 1 (rg_iso_set_i) or an automatic isolation request (iso_set_i,
// from the fault collector) sets a port's bit; only a write of 1 to HN_ISO_CLR (rg_iso_clr_i)
// clears it, and a set in the same cycle wins, so no write can undo a hardware isolation.
// Latency: a write or a done pulse in cycle t changes the register in t+1; outputs are
// decodes of the registers and of HN_ERRINJ1. Handshakes: none.

module ehn_sm_ctl (
  clk,
  rst_n,
  rg_errinj_wr_i,
  rg_errinj_sel_i,
  rg_errinj_port_i,
  cfg_errinj_kind_i,
  cfg_errinj1_i,
  rg_iso_set_i,
  rg_iso_clr_i,
  iso_set_i,
  errinj_sel_o,
  errinj_port_o,
  iso_o,
  inj_sf_sgl_o,
  inj_sf_dbl_o,
  inj_sf_done_i,
  inj_ccp_par_o,
  inj_ccp_done_i,
  inj_tmo_o,
  inj_tmo_ent_o,
  inj_tmo_done_i,
  inj_link_o,
  inj_mem_o,
  inj_iop_o,
  inj_dir_o,
  inj_ext_done_i
);

  parameter N_CCP = 8;  // coherent ports
  parameter N_IOP = 4;  // I/O ports
  parameter N_MEM = 2;  // memory ports
  parameter SF_WAYS = 16;  // snoop-filter ways
  parameter TRK_DEPTH = 128;  // tracker entries

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  `include "ehn_sm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Register writes (one-cycle pulses, values already byte-masked)
  input wire rg_errinj_wr_i;
  input wire [ERRINJ_SEL_W-1:0] rg_errinj_sel_i;
  input wire [ERRINJ_PORT_W-1:0] rg_errinj_port_i;
  // Injection selection (register-block registers)
  input wire [ERRINJ_KIND_W-1:0] cfg_errinj_kind_i;  // HN_ERRINJ.KIND
  input wire [REG_DATA_W-1:0] cfg_errinj1_i;  // HN_ERRINJ1
  input wire [N_CCP-1:0] rg_iso_set_i;  // HN_ISO bits written with 1
  input wire [N_CCP-1:0] rg_iso_clr_i;  // HN_ISO_CLR bits written with 1
  // Automatic isolation request from the fault collector
  input wire [N_CCP-1:0] iso_set_i;
  // Register views
  output wire [ERRINJ_SEL_W-1:0] errinj_sel_o;
  output wire [ERRINJ_PORT_W-1:0] errinj_port_o;
  output wire [N_CCP-1:0] iso_o;
  // Injection requests and their done reports
  output wire inj_sf_sgl_o;  // single-bit error on the next snoop-filter lookup's read
  output wire inj_sf_dbl_o;  // double-bit error on the next snoop-filter lookup's read
  input wire inj_sf_done_i;  // the snoop filter applied SF_SGL or SF_DBL
  output wire [N_CCP-1:0] inj_ccp_par_o;  // parity error on the port's next REQ message
  input wire [N_CCP-1:0] inj_ccp_done_i;  // the ingress applied CCP_PAR on that port
  output wire [TMO_KINDS-1:0] inj_tmo_o;  // per kind: the timer's next pick takes an entry
  output wire [TRK_DEPTH-1:0] inj_tmo_ent_o;  // the entries it may take
  input wire inj_tmo_done_i;  // the timeout unit applied TMO
  output wire [N_CCP-1:0] inj_link_o;  // CCP_PAR on the port's RSP, DAT or snoop-answer link
  output wire [N_MEM-1:0] inj_mem_o;  // MEM_RESP on the memory port's next R beat
  output wire [N_IOP-1:0] inj_iop_o;  // IOP_PROTO on the I/O port's next read request
  output wire inj_dir_o;  // DIR_STATE on the next owned snoop-filter hit
  input wire inj_ext_done_i;  // the link, memory, I/O or directory injection was applied

  // -------------------------------------------------------------------------
  // HN_ERRINJ
  // -------------------------------------------------------------------------
  localparam [ERRINJ_WAY_W:0] SF_WAYS_C = SF_WAYS[ERRINJ_WAY_W:0];

  reg     [  ERRINJ_SEL_W-1:0] ct_sel_q;
  reg     [  ERRINJ_SEL_W-1:0] ct_sel_d;
  reg     [ ERRINJ_PORT_W-1:0] ct_port_q;
  reg     [ ERRINJ_PORT_W-1:0] ct_port_d;
  reg     [         N_CCP-1:0] ct_port_dec;  // PORT as one-hot, coherent ports
  reg     [         N_MEM-1:0] ct_mem_dec;  // PORT as one-hot, memory ports
  reg     [         N_IOP-1:0] ct_iop_dec;  // PORT as one-hot, I/O ports
  reg     [     TRK_DEPTH-1:0] ct_ent_dec;  // HN_ERRINJ1.ENTRY as one-hot
  wire    [  ERRINJ_WAY_W-1:0] ct_way;
  wire    [ ERRINJ_WORD_W-1:0] ct_word;
  wire    [ ERRINJ_LINK_W-1:0] ct_link;
  wire    [ERRINJ_ENTRY_W-1:0] ct_entry;
  wire                         ct_entry_sel;
  wire                         ct_sf_ok;  // a way of the build and a word of the map
  wire                         ct_sel_sf;
  wire                         ct_sel_ccp;
  wire                         ct_sel_tmo;
  wire                         ct_sel_ext;  // link, memory, I/O or directory injection
  wire                         ct_done;
  integer                      port_m;
  integer                      ent_m;

  assign ct_way       = cfg_errinj1_i[HN_ERRINJ1_WAY_LSB+:ERRINJ_WAY_W];
  assign ct_word      = cfg_errinj1_i[HN_ERRINJ1_WORD_LSB+:ERRINJ_WORD_W];
  assign ct_link      = cfg_errinj1_i[HN_ERRINJ1_LINK_LSB+:ERRINJ_LINK_W];
  assign ct_entry     = cfg_errinj1_i[HN_ERRINJ1_ENTRY_LSB+:ERRINJ_ENTRY_W];
  assign ct_entry_sel = cfg_errinj1_i[HN_ERRINJ1_ENTRY_SEL_B];

  always @* begin
    ct_port_dec = {N_CCP{1'b0}};
    ct_mem_dec  = {N_MEM{1'b0}};
    ct_iop_dec  = {N_IOP{1'b0}};
    ct_ent_dec  = {TRK_DEPTH{1'b0}};
    for (port_m = 0; port_m < N_CCP; port_m = port_m + 1) begin
      ct_port_dec[port_m] = (ct_port_q == port_m[ERRINJ_PORT_W-1:0]);
    end
    for (port_m = 0; port_m < N_MEM; port_m = port_m + 1) begin
      ct_mem_dec[port_m] = (ct_port_q == port_m[ERRINJ_PORT_W-1:0]);
    end
    for (port_m = 0; port_m < N_IOP; port_m = port_m + 1) begin
      ct_iop_dec[port_m] = (ct_port_q == port_m[ERRINJ_PORT_W-1:0]);
    end
    for (ent_m = 0; ent_m < TRK_DEPTH; ent_m = ent_m + 1) begin
      ct_ent_dec[ent_m] = (ct_entry == ent_m[ERRINJ_ENTRY_W-1:0]);
    end
  end

  assign ct_sf_ok = ({1'b0, ct_way} < SF_WAYS_C) && (ct_word != 2'd3);
  assign ct_sel_sf = ((ct_sel_q == ERRINJ_SF_SGL) || (ct_sel_q == ERRINJ_SF_DBL)) && ct_sf_ok;
  assign ct_sel_ccp = (ct_sel_q == ERRINJ_CCP_PAR);
  assign ct_sel_tmo = (ct_sel_q == ERRINJ_TMO);
  assign ct_sel_ext = (ct_sel_ccp && (ct_link != ERRINJ_LINK_REQ)) ||
                      (ct_sel_q == ERRINJ_MEM_RESP) || (ct_sel_q == ERRINJ_IOP_PROTO) ||
                      (ct_sel_q == ERRINJ_DIR_STATE);

  assign inj_sf_sgl_o = ct_sel_sf && (ct_sel_q == ERRINJ_SF_SGL);
  assign inj_sf_dbl_o = ct_sel_sf && (ct_sel_q == ERRINJ_SF_DBL);
  assign inj_ccp_par_o = (ct_sel_ccp && (ct_link == ERRINJ_LINK_REQ)) ? ct_port_dec : {N_CCP{1'b0}};
  assign inj_link_o = (ct_sel_ccp && (ct_link != ERRINJ_LINK_REQ)) ? ct_port_dec : {N_CCP{1'b0}};
  assign inj_mem_o = (ct_sel_q == ERRINJ_MEM_RESP) ? ct_mem_dec : {N_MEM{1'b0}};
  assign inj_iop_o = (ct_sel_q == ERRINJ_IOP_PROTO) ? ct_iop_dec : {N_IOP{1'b0}};
  assign inj_dir_o = (ct_sel_q == ERRINJ_DIR_STATE);
  assign inj_tmo_o = {
    ct_sel_tmo && (cfg_errinj_kind_i == ERRINJ_KIND_MEM),
    ct_sel_tmo && (cfg_errinj_kind_i == ERRINJ_KIND_SNP),
    ct_sel_tmo && (cfg_errinj_kind_i == ERRINJ_KIND_REQ)
  };
  assign inj_tmo_ent_o = ct_entry_sel ? ct_ent_dec : {TRK_DEPTH{1'b1}};

  assign ct_done = ((inj_sf_sgl_o || inj_sf_dbl_o) && inj_sf_done_i) ||
                   |(inj_ccp_par_o & inj_ccp_done_i) || (ct_sel_tmo && inj_tmo_done_i) ||
                   (ct_sel_ext && inj_ext_done_i);

  always @* begin
    ct_sel_d  = ct_sel_q;
    ct_port_d = ct_port_q;
    if (rg_errinj_wr_i) begin
      ct_sel_d  = rg_errinj_sel_i;
      ct_port_d = rg_errinj_port_i;
    end else if (ct_done) begin
      ct_sel_d = ERRINJ_NONE;
    end
  end

  // HN_ERRINJ1 bits outside its fields (the register block reads them as zero)
  wire ct_unused;
  assign ct_unused = ^{cfg_errinj1_i[REG_DATA_W-1:HN_ERRINJ1_ENTRY_SEL_B+1],
                       cfg_errinj1_i[HN_ERRINJ1_ENTRY_LSB-1:HN_ERRINJ1_LINK_LSB+ERRINJ_LINK_W],
                       cfg_errinj1_i[HN_ERRINJ1_LINK_LSB-1:HN_ERRINJ1_WORD_LSB+ERRINJ_WORD_W]};

  // -------------------------------------------------------------------------
  // HN_ISO
  // -------------------------------------------------------------------------
  reg  [N_CCP-1:0] ct_iso_q;
  wire [N_CCP-1:0] ct_iso_d;

  assign ct_iso_d = (ct_iso_q & ~rg_iso_clr_i) | rg_iso_set_i | iso_set_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_sel_q  <= ERRINJ_NONE;
      ct_port_q <= {ERRINJ_PORT_W{1'b0}};
      ct_iso_q  <= {N_CCP{1'b0}};
    end else begin
      ct_sel_q  <= ct_sel_d;
      ct_port_q <= ct_port_d;
      ct_iso_q  <= ct_iso_d;
    end
  end

  assign errinj_sel_o  = ct_sel_q;
  assign errinj_port_o = ct_port_q;
  assign iso_o         = ct_iso_q;

endmodule
