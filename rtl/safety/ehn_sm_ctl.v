// ehn_sm_ctl: error-injection (HN_ERRINJ) and port-isolation (HN_ISO) controls.
// HN_ERRINJ: a register write sets SEL and PORT; the selected injection is offered as a
// level (inj_*_o) until its receiver reports it applied (inj_*_done_i), and SEL returns to
// NONE in the next cycle; a write in that cycle wins. The register block refuses SEL values
// outside the map and CCP_PAR with PORT >= N_CCP, so no other value is stored.
// HN_ISO: a software write of 1 (rg_iso_set_i) or an automatic isolation request (iso_set_i,
// from the fault collector) sets a port's bit; only a write of 1 to HN_ISO_CLR (rg_iso_clr_i)
// clears it, and a set in the same cycle wins, so no write can undo a hardware isolation.
// Latency: a write or a done pulse in cycle t changes the register in t+1; outputs are
// decodes of the registers. Handshakes: none.

module ehn_sm_ctl (
  clk,
  rst_n,
  rg_errinj_wr_i,
  rg_errinj_sel_i,
  rg_errinj_port_i,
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
  inj_tmo_done_i
);

  parameter N_CCP = 8;  // coherent ports

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Register writes (one-cycle pulses, values already byte-masked)
  input wire rg_errinj_wr_i;
  input wire [ERRINJ_SEL_W-1:0] rg_errinj_sel_i;
  input wire [ERRINJ_PORT_W-1:0] rg_errinj_port_i;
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
  output wire [N_CCP-1:0] inj_ccp_par_o;  // parity error on the port's next received message
  input wire [N_CCP-1:0] inj_ccp_done_i;  // the ingress applied CCP_PAR on that port
  output wire inj_tmo_o;  // the request timer's next pick takes an armed entry
  input wire inj_tmo_done_i;  // the timeout unit applied TMO

  // -------------------------------------------------------------------------
  // HN_ERRINJ
  // -------------------------------------------------------------------------
  reg     [ ERRINJ_SEL_W-1:0] ct_sel_q;
  reg     [ ERRINJ_SEL_W-1:0] ct_sel_d;
  reg     [ERRINJ_PORT_W-1:0] ct_port_q;
  reg     [ERRINJ_PORT_W-1:0] ct_port_d;
  reg     [        N_CCP-1:0] ct_port_dec;  // PORT as one-hot
  wire                        ct_sel_ccp;
  wire                        ct_done;
  integer                     port_m;

  always @* begin
    ct_port_dec = {N_CCP{1'b0}};
    for (port_m = 0; port_m < N_CCP; port_m = port_m + 1) begin
      ct_port_dec[port_m] = (ct_port_q == port_m[ERRINJ_PORT_W-1:0]);
    end
  end

  assign ct_sel_ccp = (ct_sel_q == ERRINJ_CCP_PAR);
  assign inj_sf_sgl_o = (ct_sel_q == ERRINJ_SF_SGL);
  assign inj_sf_dbl_o = (ct_sel_q == ERRINJ_SF_DBL);
  assign inj_ccp_par_o = ct_sel_ccp ? ct_port_dec : {N_CCP{1'b0}};
  assign inj_tmo_o = (ct_sel_q == ERRINJ_TMO);

  assign ct_done = ((inj_sf_sgl_o || inj_sf_dbl_o) && inj_sf_done_i) ||
                   |(inj_ccp_par_o & inj_ccp_done_i) || (inj_tmo_o && inj_tmo_done_i);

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
