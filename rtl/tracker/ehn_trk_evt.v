// ehn_trk_evt: tracker event decode: every event input that names an entry by index becomes a
// one-hot (or, over several ports, an OR of one-hot) vector over the entries, so the flag
// update of ehn_trk_entry is a bitwise vector operation and events for one entry in one cycle
// are never lost. Decoded: T2, action, write done, rsp_* load, read done (N_MEM), COMP_ACK of
// the coherent ports (N_CCP) and of the I/O bridge (N_IOP), atomic done, timeout errors of
// the safety manager (kinds MEM and SNP), memory read and write handshakes.
// A COMP_ACK counts only for an entry whose requester is the port that sent it; one from a
// coherent port naming another requester's entry changes nothing and is reported
// (flt_comp_o[p], registered) unless the port is isolated (sm_iso_i): an isolated port's
// entries end their COMP_ACK wait at the isolation and may free and be taken by another
// port before its client's COMP_ACK comes. An I/O COMP_ACK naming another requester's entry
// is ignored.
// Isolation: iso_o[k] (registered) is set while entry k's requester is an isolated coherent
// port (sm_iso_i).
// Latency: combinational, except flt_comp_o and iso_o (registered). Timing: predecoded
// decoders (about 3 levels) and an OR over the ports; the requester check is a 4-bit compare
// per entry and port from the src flops. Handshakes: none; all inputs are pulses or levels.

module ehn_trk_evt (
  clk,
  rst_n,
  t2_valid_i,
  t2_idx_i,
  act_valid_i,
  act_trk_i,
  mw_done_valid_i,
  mw_done_trk_i,
  rsp_load_i,
  rsp_load_idx_i,
  rd_done_valid_i,
  rd_done_trk_i,
  comp_valid_i,
  comp_trk_i,
  iob_cack_valid_i,
  iob_cack_trk_i,
  at_done_valid_i,
  at_done_trk_i,
  tmo_err_valid_i,
  tmo_err_kind_i,
  tmo_err_trk_i,
  mr_hs_i,
  mr_hs_trk_i,
  mw_hs_i,
  mw_hs_trk_i,
  sm_iso_i,
  ent_src_i,
  t2_vec_o,
  act_vec_o,
  mw_done_vec_o,
  rsp_load_vec_o,
  rd_done_vec_o,
  comp_vec_o,
  at_done_vec_o,
  tmo_mem_vec_o,
  tmo_snp_vec_o,
  mem_hs_vec_o,
  ccp_own_o,
  iso_o,
  flt_comp_o
);

  parameter N_CCP = 8;  // coherent ports (completion inputs)
  parameter N_IOP = 4;  // I/O ports (completion inputs of the I/O bridge)
  parameter N_MEM = 2;  // memory ports (read-done inputs)
  parameter TRK_DEPTH = 128;  // entries, power of 2

  `include "ehn_defs.vh"
  `include "ehn_sm_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);

  input wire clk;
  input wire rst_n;
  // Events by entry index
  input wire t2_valid_i;  // an entry is in T2
  input wire [TRK_W-1:0] t2_idx_i;
  input wire act_valid_i;  // protocol engine action
  input wire [TRK_W-1:0] act_trk_i;
  input wire mw_done_valid_i;  // write in the write-back buffer
  input wire [TRK_W-1:0] mw_done_trk_i;
  input wire rsp_load_i;  // rsp_* register loads this entry's response
  input wire [TRK_W-1:0] rsp_load_idx_i;
  input wire [N_MEM-1:0] rd_done_valid_i;  // memory read delivered or dropped
  input wire [N_MEM*TRK_W-1:0] rd_done_trk_i;
  input wire [N_CCP-1:0] comp_valid_i;  // COMP_ACK of a coherent port
  input wire [N_CCP*TRK_W-1:0] comp_trk_i;
  input wire [N_IOP-1:0] iob_cack_valid_i;  // COMP_ACK of an I/O port (bridge)
  input wire [N_IOP*TRK_W-1:0] iob_cack_trk_i;
  input wire at_done_valid_i;  // atomic result in the write-back buffer
  input wire [TRK_W-1:0] at_done_trk_i;
  input wire tmo_err_valid_i;  // timeout error of the safety manager
  input wire [TMO_KIND_W-1:0] tmo_err_kind_i;
  input wire [TRK_W-1:0] tmo_err_trk_i;
  input wire mr_hs_i;  // memory read request taken (mr_* handshake)
  input wire [TRK_W-1:0] mr_hs_trk_i;
  input wire mw_hs_i;  // memory write request taken (mw_* handshake)
  input wire [TRK_W-1:0] mw_hs_trk_i;
  // Isolated coherent ports (HN_ISO, level)
  input wire [N_CCP-1:0] sm_iso_i;
  // Requester of every entry, entry i at [i*SRC_W +: SRC_W]
  input wire [TRK_DEPTH*SRC_W-1:0] ent_src_i;
  // Decoded vectors over the entries
  output wire [TRK_DEPTH-1:0] t2_vec_o;
  output wire [TRK_DEPTH-1:0] act_vec_o;
  output wire [TRK_DEPTH-1:0] mw_done_vec_o;
  output wire [TRK_DEPTH-1:0] rsp_load_vec_o;
  output reg [TRK_DEPTH-1:0] rd_done_vec_o;
  output reg [TRK_DEPTH-1:0] comp_vec_o;  // checked against the requester
  output wire [TRK_DEPTH-1:0] at_done_vec_o;
  output wire [TRK_DEPTH-1:0] tmo_mem_vec_o;  // memory timeout error
  output wire [TRK_DEPTH-1:0] tmo_snp_vec_o;  // snoop timeout error
  output wire [TRK_DEPTH-1:0] mem_hs_vec_o;  // AR or AW of the entry issued
  // [p*TRK_DEPTH+k]: entry k's requester is coherent port p
  output wire [N_CCP*TRK_DEPTH-1:0] ccp_own_o;
  // Registered: entry k's requester is an isolated coherent port
  output reg [TRK_DEPTH-1:0] iso_o;
  // COMP_ACK from a port that is not the entry's requester (registered pulse per port)
  output reg [N_CCP-1:0] flt_comp_o;

  // -------------------------------------------------------------------------
  // Single-index events
  // -------------------------------------------------------------------------
  wire [TRK_DEPTH-1:0] tmo_vec;
  wire [TRK_DEPTH-1:0] mr_hs_vec;
  wire [TRK_DEPTH-1:0] mw_hs_vec;

  ehn_trk_dec #(
    .DEPTH(TRK_DEPTH)
  ) u_t2_dec (
    .en_i (t2_valid_i),
    .idx_i(t2_idx_i),
    .oh_o (t2_vec_o)
  );

  ehn_trk_dec #(
    .DEPTH(TRK_DEPTH)
  ) u_act_dec (
    .en_i (act_valid_i),
    .idx_i(act_trk_i),
    .oh_o (act_vec_o)
  );

  ehn_trk_dec #(
    .DEPTH(TRK_DEPTH)
  ) u_mw_done_dec (
    .en_i (mw_done_valid_i),
    .idx_i(mw_done_trk_i),
    .oh_o (mw_done_vec_o)
  );

  ehn_trk_dec #(
    .DEPTH(TRK_DEPTH)
  ) u_rsp_load_dec (
    .en_i (rsp_load_i),
    .idx_i(rsp_load_idx_i),
    .oh_o (rsp_load_vec_o)
  );

  ehn_trk_dec #(
    .DEPTH(TRK_DEPTH)
  ) u_at_done_dec (
    .en_i (at_done_valid_i),
    .idx_i(at_done_trk_i),
    .oh_o (at_done_vec_o)
  );

  ehn_trk_dec #(
    .DEPTH(TRK_DEPTH)
  ) u_tmo_dec (
    .en_i (tmo_err_valid_i),
    .idx_i(tmo_err_trk_i),
    .oh_o (tmo_vec)
  );

  ehn_trk_dec #(
    .DEPTH(TRK_DEPTH)
  ) u_mr_hs_dec (
    .en_i (mr_hs_i),
    .idx_i(mr_hs_trk_i),
    .oh_o (mr_hs_vec)
  );

  ehn_trk_dec #(
    .DEPTH(TRK_DEPTH)
  ) u_mw_hs_dec (
    .en_i (mw_hs_i),
    .idx_i(mw_hs_trk_i),
    .oh_o (mw_hs_vec)
  );

  // A request timeout is reported only; it does not reach the entries.
  assign tmo_mem_vec_o = tmo_vec & {TRK_DEPTH{tmo_err_kind_i == TMO_MEM}};
  assign tmo_snp_vec_o = tmo_vec & {TRK_DEPTH{tmo_err_kind_i == TMO_SNP}};
  assign mem_hs_vec_o  = mr_hs_vec | mw_hs_vec;

  // -------------------------------------------------------------------------
  // Read done: ports are ORed, any number of events per entry per cycle
  // -------------------------------------------------------------------------
  wire    [N_MEM*TRK_DEPTH-1:0] rd_done_dec;
  integer                       mem_i;

  genvar mem_g;
  generate
    for (mem_g = 0; mem_g < N_MEM; mem_g = mem_g + 1) begin : g_rd_done
      ehn_trk_dec #(
        .DEPTH(TRK_DEPTH)
      ) u_dec (
        .en_i (rd_done_valid_i[mem_g]),
        .idx_i(rd_done_trk_i[mem_g*TRK_W+:TRK_W]),
        .oh_o (rd_done_dec[mem_g*TRK_DEPTH+:TRK_DEPTH])
      );
    end
  endgenerate

  always @* begin
    rd_done_vec_o = {TRK_DEPTH{1'b0}};
    for (mem_i = 0; mem_i < N_MEM; mem_i = mem_i + 1) begin
      rd_done_vec_o = rd_done_vec_o | rd_done_dec[mem_i*TRK_DEPTH+:TRK_DEPTH];
    end
  end

  // -------------------------------------------------------------------------
  // Requester of every entry, one-hot over the coherent and the I/O ports
  // -------------------------------------------------------------------------
  wire [N_IOP*TRK_DEPTH-1:0] iop_own;  // [q*TRK_DEPTH+k]: entry k's requester is I/O port q

  genvar ent_g;
  genvar own_g;
  generate
    for (ent_g = 0; ent_g < TRK_DEPTH; ent_g = ent_g + 1) begin : g_ent
      wire                  src_io;
      wire [CCP_PORT_W-1:0] src_port;
      assign src_io   = ent_src_i[ent_g*SRC_W+SRC_IO_B];
      assign src_port = ent_src_i[ent_g*SRC_W+:CCP_PORT_W];
      for (own_g = 0; own_g < N_CCP; own_g = own_g + 1) begin : g_ccp
        localparam [CCP_PORT_W-1:0] PORT_IDX = own_g;
        assign ccp_own_o[own_g*TRK_DEPTH+ent_g] = ~src_io & (src_port == PORT_IDX);
      end
      for (own_g = 0; own_g < N_IOP; own_g = own_g + 1) begin : g_iop
        localparam [CCP_PORT_W-1:0] PORT_IDX = own_g;
        assign iop_own[own_g*TRK_DEPTH+ent_g] = src_io & (src_port == PORT_IDX);
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // COMP_ACK, checked against the requester
  // -------------------------------------------------------------------------
  wire    [N_CCP*TRK_DEPTH-1:0] comp_dec;
  wire    [N_IOP*TRK_DEPTH-1:0] cack_dec;
  reg     [          N_CCP-1:0] comp_bad;
  reg     [      TRK_DEPTH-1:0] iso_d;
  integer                       ccp_i;
  integer                       iop_i;

  genvar ccp_g;
  generate
    for (ccp_g = 0; ccp_g < N_CCP; ccp_g = ccp_g + 1) begin : g_comp
      ehn_trk_dec #(
        .DEPTH(TRK_DEPTH)
      ) u_dec (
        .en_i (comp_valid_i[ccp_g]),
        .idx_i(comp_trk_i[ccp_g*TRK_W+:TRK_W]),
        .oh_o (comp_dec[ccp_g*TRK_DEPTH+:TRK_DEPTH])
      );
    end
  endgenerate

  genvar iop_g;
  generate
    for (iop_g = 0; iop_g < N_IOP; iop_g = iop_g + 1) begin : g_cack
      ehn_trk_dec #(
        .DEPTH(TRK_DEPTH)
      ) u_dec (
        .en_i (iob_cack_valid_i[iop_g]),
        .idx_i(iob_cack_trk_i[iop_g*TRK_W+:TRK_W]),
        .oh_o (cack_dec[iop_g*TRK_DEPTH+:TRK_DEPTH])
      );
    end
  endgenerate

  always @* begin
    comp_vec_o = {TRK_DEPTH{1'b0}};
    comp_bad   = {N_CCP{1'b0}};
    iso_d      = {TRK_DEPTH{1'b0}};
    for (ccp_i = 0; ccp_i < N_CCP; ccp_i = ccp_i + 1) begin
      comp_vec_o = comp_vec_o | (comp_dec[ccp_i*TRK_DEPTH+:TRK_DEPTH] &
                                 ccp_own_o[ccp_i*TRK_DEPTH+:TRK_DEPTH]);
      comp_bad[ccp_i] = |(comp_dec[ccp_i*TRK_DEPTH+:TRK_DEPTH] &
                          ~ccp_own_o[ccp_i*TRK_DEPTH+:TRK_DEPTH]) & ~sm_iso_i[ccp_i];
      iso_d = iso_d | (ccp_own_o[ccp_i*TRK_DEPTH+:TRK_DEPTH] & {TRK_DEPTH{sm_iso_i[ccp_i]}});
    end
    for (iop_i = 0; iop_i < N_IOP; iop_i = iop_i + 1) begin
      comp_vec_o = comp_vec_o | (cack_dec[iop_i*TRK_DEPTH+:TRK_DEPTH] &
                                 iop_own[iop_i*TRK_DEPTH+:TRK_DEPTH]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_comp_o <= {N_CCP{1'b0}};
      iso_o      <= {TRK_DEPTH{1'b0}};
    end else begin
      flt_comp_o <= comp_bad;
      iso_o      <= iso_d;
    end
  end

endmodule
