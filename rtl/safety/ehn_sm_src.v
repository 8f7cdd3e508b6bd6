// ehn_sm_src: fault records of the units, per fault source and cycle.
// Each source of doc/units/safety.rst (Fault sources and classes) gets one record {port,
// tracker entry, locator, line} per cycle (per-port vectors give their lowest port; of several
// units the first in the order below), the number of its events in the cycle (flt_num_o, so
// the collector counts and flags the ones not logged) and, for the sources that name a faulty
// client, every coherent port named (flt_ports_o, for automatic isolation). Timeout sources
// come from the safety manager's timeout unit and are zero here.
// CCP_PARITY: REQ, DAT and RSP parity per port. CCP_ILLEGAL: the protocol engine's illegal
// row (port, entry, line), the snoop unit's unexpected answer (port, entry), then per port the
// ingress (REQ, DAT), the RSP intake, a COMP_ACK of another port's entry and direct
// transfer's stray forwarded line. SF_CORR / SF_UNCORR: the snoop filter's event with the
// lookup's requester, entry and line when it comes with a result. MEM_RESP: per memory port
// (lowest first) an R error (entry = RID, line from the entry record) before a B error
// (line of the write, entry zero), then the tracker's late R or B after a memory timeout
// (lowest entry; entry and its line). CCP_TMO: per port. DIR_TAG: the snoop filter's record.
// Latency: one register: a unit's event in cycle t is a record here in t+1.
// Handshakes: none.

module ehn_sm_src (
  clk,
  rst_n,
  ing_req_parity_i,
  ing_dat_parity_i,
  crsp_parity_i,
  pe_err_valid_i,
  pe_err_src_i,
  pe_err_trk_i,
  pe_err_line_i,
  snp_illegal_i,
  snp_illegal_port_i,
  snp_illegal_trk_i,
  ing_req_illegal_i,
  ing_dat_illegal_i,
  crsp_illegal_i,
  trk_comp_illegal_i,
  dtx_stray_i,
  dtx_stray_port_i,
  sf_corr_i,
  sf_uncorr_i,
  sf_rec_i,
  sf_rec_src_i,
  sf_rec_trk_i,
  sf_rec_line_i,
  mi_r_valid_i,
  mi_r_kind_i,
  mi_r_id_i,
  mi_b_valid_i,
  mi_b_kind_i,
  mi_b_line_i,
  trk_late_mem_i,
  ent_line_i,
  iop_proto_i,
  dir_valid_i,
  dir_state_i,
  dir_owner_i,
  dir_sharers_i,
  inj_dir_i,
  inj_dir_done_o,
  dir_trk_i,
  dir_line_i,
  ing_tmo_i,
  dir_tag_valid_i,
  dir_tag_way_i,
  dir_tag_line_ok_i,
  dir_tag_line_i,
  dir_code_valid_i,
  dir_code_trk_i,
  dir_code_line_i,
  flt_valid_o,
  flt_port_o,
  flt_trk_o,
  flt_loc_o,
  flt_line_o,
  flt_num_o,
  flt_ports_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter N_MEM = 2;  // memory ports, 1 to 4
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2 from 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52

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
  // CCP_PARITY events per coherent port (registered in their units)
  input wire [N_CCP-1:0] ing_req_parity_i;
  input wire [N_CCP-1:0] ing_dat_parity_i;
  input wire [N_CCP-1:0] crsp_parity_i;
  // CCP_ILLEGAL: protocol engine record, snoop unit record, per-port events
  input wire pe_err_valid_i;
  input wire [SRC_W-1:0] pe_err_src_i;
  input wire [TRK_W-1:0] pe_err_trk_i;
  input wire [LINE_W-1:0] pe_err_line_i;
  input wire snp_illegal_i;
  input wire [CCP_PORT_W-1:0] snp_illegal_port_i;
  input wire [TRK_W-1:0] snp_illegal_trk_i;
  input wire [N_CCP-1:0] ing_req_illegal_i;
  input wire [N_CCP-1:0] ing_dat_illegal_i;
  input wire [N_CCP-1:0] crsp_illegal_i;
  input wire [N_CCP-1:0] trk_comp_illegal_i;
  input wire dtx_stray_i;
  input wire [CCP_PORT_W-1:0] dtx_stray_port_i;
  // SF_CORR / SF_UNCORR and the lookup record when the event comes with a result
  input wire sf_corr_i;
  input wire sf_uncorr_i;
  input wire sf_rec_i;
  input wire [SRC_W-1:0] sf_rec_src_i;
  input wire [TRK_W-1:0] sf_rec_trk_i;
  input wire [LINE_W-1:0] sf_rec_line_i;
  // MEM_RESP: memory interface fault events per memory port
  input wire [N_MEM-1:0] mi_r_valid_i;
  input wire [N_MEM*MIF_FLT_R_KIND_W-1:0] mi_r_kind_i;
  input wire [N_MEM*MEM_ID_W-1:0] mi_r_id_i;
  input wire [N_MEM-1:0] mi_b_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [N_MEM*MIF_FLT_B_KIND_W-1:0] mi_b_kind_i;  // every kind counts alike
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [N_MEM*LINE_W-1:0] mi_b_line_i;
  // MEM_RESP: per entry, a read or write done after the entry's memory timeout (the late R
  // or B, dropped; registered in the tracker)
  input wire [TRK_DEPTH-1:0] trk_late_mem_i;
  // Per-entry line records of the tracker (for the line of an R error)
  input wire [TRK_DEPTH*LINE_W-1:0] ent_line_i;
  // IOP_PROTO: the I/O bridge's fault events per I/O port
  input wire [N_IOP-1:0] iop_proto_i;
  // DIR_STATE: the snoop filter's lookup result (registered there): a hit without an
  // uncorrectable error, its state and owner fields, the lookup's entry and line
  input wire dir_valid_i;
  input wire [DIR_ST_W-1:0] dir_state_i;
  input wire [CCP_PORT_W-1:0] dir_owner_i;
  input wire [N_CCP-1:0] dir_sharers_i;  // holders, the owner included
  // DIR_STATE injection (HN_ERRINJ): the next hit in EM, O or F is checked as if its owner
  // held no copy; done in the cycle of that hit
  input wire inj_dir_i;
  output wire inj_dir_done_o;
  input wire [TRK_W-1:0] dir_trk_i;
  input wire [LINE_W-1:0] dir_line_i;
  // CCP_TMO: the ingress's per-port timeout pulses (a head, write-data slot or credit held
  // past its bound)
  input wire [N_CCP-1:0] ing_tmo_i;
  // DIR_TAG: the snoop filter's lost-tag record: way, and the line when known (otherwise the
  // set index in the line's low bits)
  input wire dir_tag_valid_i;
  input wire [FLT_WAY_W-1:0] dir_tag_way_i;
  input wire dir_tag_line_ok_i;
  input wire [LINE_W-1:0] dir_tag_line_i;
  // DIR_STATE: the protocol engine's recovery of a way whose state code the directory mode
  // lacks (registered there): the action's entry and the way's own line
  input wire dir_code_valid_i;
  input wire [TRK_W-1:0] dir_code_trk_i;
  input wire [LINE_W-1:0] dir_code_line_i;
  // One record per source (registered)
  output wire [FLT_N-1:0] flt_valid_o;
  output wire [FLT_N*SRC_W-1:0] flt_port_o;
  output wire [FLT_N*TRK_W-1:0] flt_trk_o;
  output wire [FLT_N*FLT_LOC_W-1:0] flt_loc_o;  // {ASET, WAY}
  output wire [FLT_N*LINE_W-1:0] flt_line_o;
  output wire [FLT_N*FLT_NUM_W-1:0] flt_num_o;  // events of the source in the cycle
  output wire [FLT_N*N_CCP-1:0] flt_ports_o;  // coherent ports named as faulty clients

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_sm_src: N_CCP must be 1 to 16");
    end
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_sm_src: N_IOP must be 1 to 8");
    end
    if (N_MEM < 1 || N_MEM > 4) begin : g_bad_n_mem
      $error("ehn_sm_src: N_MEM must be 1 to 4");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_sm_src: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_sm_src: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // CCP_PARITY: lowest port with a parity event
  // -------------------------------------------------------------------------
  wire    [N_CCP-1:0] src_par_vec;
  wire    [N_CCP-1:0] src_par_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [N_CCP-1:0] src_par_above;
  wire    [N_CCP-1:0] src_ill_above;
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [SRC_W-1:0] src_par_port;
  integer             par_m;

  assign src_par_vec = ing_req_parity_i | ing_dat_parity_i | crsp_parity_i;

  // Port number of the one-hot first port: an AND-OR with the constant indices.
  always @* begin
    src_par_port = {SRC_W{1'b0}};
    for (par_m = 0; par_m < N_CCP; par_m = par_m + 1) begin
      src_par_port = src_par_port | ({SRC_W{src_par_first[par_m]}} & par_m[SRC_W-1:0]);
    end
  end

  ehn_first_one #(
    .N(N_CCP)
  ) u_par_first (
    .vec_i  (src_par_vec),
    .first_o(src_par_first),
    .above_o(src_par_above)
  );

  // -------------------------------------------------------------------------
  // CCP_ILLEGAL: engine record, snoop record, then the lowest port of the others
  // -------------------------------------------------------------------------
  wire    [ N_CCP-1:0] src_ill_vec;
  wire    [ N_CCP-1:0] src_ill_first;
  wire    [ N_CCP-1:0] src_stray_oh;
  reg     [ SRC_W-1:0] src_ill_port;
  reg     [ TRK_W-1:0] src_ill_trk;
  reg     [LINE_W-1:0] src_ill_line;
  wire                 src_ill_valid;
  reg     [ SRC_W-1:0] src_ill_enc;
  integer              ill_m;

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_stray
      localparam [CCP_PORT_W-1:0] PORT_IDX = port;
      assign src_stray_oh[port] = dtx_stray_i & (dtx_stray_port_i == PORT_IDX);
    end
  endgenerate

  assign src_ill_vec = ing_req_illegal_i | ing_dat_illegal_i | crsp_illegal_i |
                       trk_comp_illegal_i | src_stray_oh;
  assign src_ill_valid = pe_err_valid_i | snp_illegal_i | (|src_ill_vec);

  ehn_first_one #(
    .N(N_CCP)
  ) u_ill_first (
    .vec_i  (src_ill_vec),
    .first_o(src_ill_first),
    .above_o(src_ill_above)
  );

  always @* begin
    src_ill_enc = {SRC_W{1'b0}};
    for (ill_m = 0; ill_m < N_CCP; ill_m = ill_m + 1) begin
      src_ill_enc = src_ill_enc | ({SRC_W{src_ill_first[ill_m]}} & ill_m[SRC_W-1:0]);
    end
  end

  always @* begin
    src_ill_port = src_ill_enc;
    src_ill_trk  = {TRK_W{1'b0}};
    src_ill_line = {LINE_W{1'b0}};
    if (pe_err_valid_i) begin
      src_ill_port = pe_err_src_i;
      src_ill_trk  = pe_err_trk_i;
      src_ill_line = pe_err_line_i;
    end else if (snp_illegal_i) begin
      src_ill_port = {1'b0, snp_illegal_port_i};
      src_ill_trk  = snp_illegal_trk_i;
    end
  end

  // -------------------------------------------------------------------------
  // CCP_TMO: lowest port with a timeout pulse
  // -------------------------------------------------------------------------
  localparam PORT_IDX_W = (N_CCP > 1) ? $clog2(N_CCP) : 1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  src_tmo_any;  // the source's valid is |ing_tmo_i
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PORT_IDX_W-1:0] src_tmo_idx;
  wire [     SRC_W-1:0] src_tmo_port;

  ehn_prio_enc #(
    .N(N_CCP)
  ) u_tmo_first (
    .req_i  (ing_tmo_i),
    .valid_o(src_tmo_any),
    .idx_o  (src_tmo_idx)
  );

  assign src_tmo_port = {{(SRC_W - PORT_IDX_W) {1'b0}}, src_tmo_idx};

  // -------------------------------------------------------------------------
  // IOP_PROTO: lowest I/O port, named as a requester {1, port}
  // -------------------------------------------------------------------------
  wire    [N_IOP-1:0] src_iop_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [N_IOP-1:0] src_iop_above;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [SRC_W-1:0] src_iop_port;
  integer             iop_m;

  ehn_first_one #(
    .N(N_IOP)
  ) u_iop_first (
    .vec_i  (iop_proto_i),
    .first_o(src_iop_first),
    .above_o(src_iop_above)
  );

  always @* begin
    src_iop_port = {SRC_W{1'b0}};
    for (iop_m = 0; iop_m < N_IOP; iop_m = iop_m + 1) begin
      src_iop_port = src_iop_port | ({SRC_W{src_iop_first[iop_m]}} & iop_m[SRC_W-1:0]);
    end
    src_iop_port[SRC_IO_B] = 1'b1;
  end

  // -------------------------------------------------------------------------
  // MEM_RESP: lowest memory port, an R error before a B error
  // -------------------------------------------------------------------------
  reg                     src_mem_valid;
  reg     [    TRK_W-1:0] src_mem_trk;
  reg     [   LINE_W-1:0] src_mem_line;
  reg                     src_mem_found;
  reg     [    TRK_W-1:0] src_r_trk;
  reg                     src_r_resp;
  integer                 mem_m;
  integer                 ent_m;
  wire    [TRK_DEPTH-1:0] src_late_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [TRK_DEPTH-1:0] src_late_above;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    TRK_W-1:0] src_late_trk;
  reg     [   LINE_W-1:0] src_late_line;

  // The late completion's entry: first one, its index and its line by one-hot AND-OR (in
  // parallel, no compare after the priority stage).
  ehn_first_one #(
    .N(TRK_DEPTH)
  ) u_late_first (
    .vec_i  (trk_late_mem_i),
    .first_o(src_late_first),
    .above_o(src_late_above)
  );

  ehn_onehot_enc #(
    .N(TRK_DEPTH)
  ) u_late_enc (
    .onehot_i(src_late_first),
    .idx_o   (src_late_trk)
  );

  always @* begin
    src_late_line = {LINE_W{1'b0}};
    for (ent_m = 0; ent_m < TRK_DEPTH; ent_m = ent_m + 1) begin
      src_late_line = src_late_line | ({LINE_W{src_late_first[ent_m]}} &
                                       ent_line_i[ent_m*LINE_W+:LINE_W]);
    end
  end

  always @* begin
    src_mem_valid = |mi_r_valid_i | |mi_b_valid_i | |trk_late_mem_i;
    src_mem_found = 1'b0;
    src_r_trk     = {TRK_W{1'b0}};
    src_r_resp    = 1'b0;
    src_mem_trk   = {TRK_W{1'b0}};
    src_mem_line  = {LINE_W{1'b0}};
    // R first: an error beat names its tracker entry by its RID (bit TRK_W clear); a stray
    // RID names none, so its record stays zero.
    for (mem_m = 0; mem_m < N_MEM; mem_m = mem_m + 1) begin
      if (mi_r_valid_i[mem_m] && !src_mem_found) begin
        src_mem_found = 1'b1;
        src_r_resp    = (mi_r_kind_i[mem_m*MIF_FLT_R_KIND_W+:MIF_FLT_R_KIND_W] == MIF_FLT_R_RESP);
        src_r_trk     = mi_r_id_i[mem_m*MEM_ID_W+:TRK_W];
      end
    end
    for (mem_m = 0; mem_m < N_MEM; mem_m = mem_m + 1) begin
      if (mi_b_valid_i[mem_m] && !src_mem_found) begin
        src_mem_found = 1'b1;
        src_mem_line  = mi_b_line_i[mem_m*LINE_W+:LINE_W];
      end
    end
    if (src_r_resp) begin
      src_mem_trk = src_r_trk;
      // The entry's line: one AND-OR over the entry records with the decoded RID.
      for (ent_m = 0; ent_m < TRK_DEPTH; ent_m = ent_m + 1) begin
        src_mem_line = src_mem_line | ({LINE_W{src_r_trk == ent_m[TRK_W-1:0]}} &
                                       ent_line_i[ent_m*LINE_W+:LINE_W]);
      end
    end
    if (!src_mem_found) begin
      src_mem_trk  = src_late_trk;
      src_mem_line = src_late_line;
    end
  end

  // -------------------------------------------------------------------------
  // DIR_STATE: a way that decodes (no code-word error) but whose fields contradict its
  // state: a hit in a stable state with an owner (EM, O, F) whose owner is not among its
  // sharers (the sharer vector holds every holder, the owner included; an owner field that
  // names no coherent port is never among them); a busy state with an owner (BE, code 7)
  // whose owner field names no coherent port (a recovery way, DIR_BE whose owner is not
  // among its sharers, is legal and comes with the recovery flag, not as a hit); and a state
  // code the directory mode lacks, which the protocol engine recovers (dir_code_valid_i, its
  // record taken first). The injection clears the owner's sharer bit as the check sees it.
  // -------------------------------------------------------------------------
  localparam [CCP_PORT_W:0] N_CCP_PORTS = N_CCP[CCP_PORT_W:0];
  wire             src_dir_stable;  // EM, O or F
  wire             src_dir_busy;  // BE or code 7
  wire [N_CCP-1:0] src_dir_owner_oh;
  wire             src_dir_held;  // the owner is among the sharers
  wire             src_dir_inj;  // this hit takes the injection
  wire             src_dir_bad;

  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_dir_owner
      localparam [CCP_PORT_W-1:0] OWNER_IDX = port;
      assign src_dir_owner_oh[port] = (dir_owner_i == OWNER_IDX);
    end
  endgenerate

  assign src_dir_stable = (dir_state_i == DIR_EM) | (dir_state_i == DIR_O) | (dir_state_i == DIR_F);
  assign src_dir_busy = (dir_state_i == DIR_BE) | (dir_state_i == DIR_BO);
  assign src_dir_inj = inj_dir_i & dir_valid_i & src_dir_stable;
  assign src_dir_held = |(src_dir_owner_oh & dir_sharers_i) & !src_dir_inj;
  assign src_dir_bad = (dir_valid_i & src_dir_stable & !src_dir_held) |
                       (dir_valid_i & src_dir_busy & ({1'b0, dir_owner_i} >= N_CCP_PORTS)) |
                       dir_code_valid_i;
  assign inj_dir_done_o = src_dir_inj;

  // -------------------------------------------------------------------------
  // Event numbers and named ports (doc/units/safety.rst, Fault sources and classes)
  // -------------------------------------------------------------------------
  // Each number is one popcount over the events of its source: the per-port vector and the
  // single events of the cycle, with one more bit when some port has two or more events (so
  // that the number is above one and the collector flags what it does not log).
  localparam PAR_EV_N = N_CCP + 1;
  localparam ILL_EV_N = N_CCP + 3;
  localparam MEM_EV_N = 2 * N_MEM + 2;

  wire [    N_CCP-1:0] src_par_multi;  // per port: errors on two or more links
  wire [    N_CCP-1:0] src_ill_multi;  // per port: two or more illegal events
  wire [    N_CCP-1:0] src_pe_oh;  // the engine's requester, when a coherent port
  wire [    N_CCP-1:0] src_snp_oh;  // the snoop unit's answering port
  wire [FLT_NUM_W-1:0] src_par_num;
  wire [FLT_NUM_W-1:0] src_ill_num;
  wire [FLT_NUM_W-1:0] src_mem_num;
  wire [FLT_NUM_W-1:0] src_iop_num;
  wire [FLT_NUM_W-1:0] src_tmo_num;
  wire [FLT_NUM_W-1:0] src_one_num;  // a source with one event per cycle
  wire                 src_late_more;  // two or more late completions

  assign src_late_more = |(trk_late_mem_i & src_late_above);
  assign src_one_num   = {{(FLT_NUM_W - 1) {1'b0}}, 1'b1};

  ehn_popcount #(
    .N(PAR_EV_N),
    .W(FLT_NUM_W)
  ) u_par_num (
    .vec_i({|src_par_multi, src_par_vec}),
    .cnt_o(src_par_num)
  );

  ehn_popcount #(
    .N(ILL_EV_N),
    .W(FLT_NUM_W)
  ) u_ill_num (
    .vec_i({snp_illegal_i, pe_err_valid_i, |src_ill_multi, src_ill_vec}),
    .cnt_o(src_ill_num)
  );

  ehn_popcount #(
    .N(MEM_EV_N),
    .W(FLT_NUM_W)
  ) u_mem_num (
    .vec_i({src_late_more, |trk_late_mem_i, mi_b_valid_i, mi_r_valid_i}),
    .cnt_o(src_mem_num)
  );

  ehn_popcount #(
    .N(N_IOP),
    .W(FLT_NUM_W)
  ) u_iop_num (
    .vec_i(iop_proto_i),
    .cnt_o(src_iop_num)
  );

  ehn_popcount #(
    .N(N_CCP),
    .W(FLT_NUM_W)
  ) u_tmo_num (
    .vec_i(ing_tmo_i),
    .cnt_o(src_tmo_num)
  );

  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port_ev
      localparam [SRC_W-1:0] PORT_SRC = port;
      wire a;
      wire b;
      wire c;
      wire d;
      wire e;

      assign src_par_multi[port] = (ing_req_parity_i[port] & ing_dat_parity_i[port]) |
                                   (ing_req_parity_i[port] & crsp_parity_i[port]) |
                                   (ing_dat_parity_i[port] & crsp_parity_i[port]);
      assign a = ing_req_illegal_i[port];
      assign b = ing_dat_illegal_i[port];
      assign c = crsp_illegal_i[port];
      assign d = trk_comp_illegal_i[port];
      assign e = src_stray_oh[port];
      assign src_ill_multi[port] = (a & (b | c | d | e)) | (b & (c | d | e)) | (c & (d | e)) |
                                   (d & e);
      assign src_pe_oh[port] = pe_err_valid_i & (pe_err_src_i == PORT_SRC);
      assign src_snp_oh[port] = snp_illegal_i & (snp_illegal_port_i == PORT_SRC[CCP_PORT_W-1:0]);
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Records of every source, registered
  // -------------------------------------------------------------------------
  wire [          FLT_N-1:0] src_valid_d;
  reg  [    FLT_N*SRC_W-1:0] src_port_d;
  reg  [    FLT_N*TRK_W-1:0] src_trk_d;
  reg  [FLT_N*FLT_LOC_W-1:0] src_loc_d;
  reg  [   FLT_N*LINE_W-1:0] src_line_d;
  reg  [FLT_N*FLT_NUM_W-1:0] src_num_d;
  reg  [    FLT_N*N_CCP-1:0] src_ports_d;
  reg  [          FLT_N-1:0] src_valid_q;
  reg  [    FLT_N*SRC_W-1:0] src_port_q;
  reg  [    FLT_N*TRK_W-1:0] src_trk_q;
  reg  [FLT_N*FLT_LOC_W-1:0] src_loc_q;
  reg  [   FLT_N*LINE_W-1:0] src_line_q;
  reg  [FLT_N*FLT_NUM_W-1:0] src_num_q;
  reg  [    FLT_N*N_CCP-1:0] src_ports_q;

  assign src_valid_d[FLT_CCP_PARITY]  = |src_par_vec;
  assign src_valid_d[FLT_CCP_ILLEGAL] = src_ill_valid;
  assign src_valid_d[FLT_SF_CORR]     = sf_corr_i;
  assign src_valid_d[FLT_SF_UNCORR]   = sf_uncorr_i;
  assign src_valid_d[FLT_REQ_TMO]     = 1'b0;
  assign src_valid_d[FLT_SNP_TMO]     = 1'b0;
  assign src_valid_d[FLT_MEM_TMO]     = 1'b0;
  assign src_valid_d[FLT_MEM_RESP]    = src_mem_valid;
  assign src_valid_d[FLT_IOP_PROTO]   = |iop_proto_i;
  assign src_valid_d[FLT_DIR_STATE]   = src_dir_bad;
  assign src_valid_d[FLT_CCP_TMO]     = |ing_tmo_i;
  assign src_valid_d[FLT_DIR_TAG]     = dir_tag_valid_i;

  always @* begin
    src_port_d                                 = {(FLT_N * SRC_W) {1'b0}};
    src_trk_d                                  = {(FLT_N * TRK_W) {1'b0}};
    src_loc_d                                  = {(FLT_N * FLT_LOC_W) {1'b0}};
    src_line_d                                 = {(FLT_N * LINE_W) {1'b0}};

    src_port_d[FLT_CCP_PARITY*SRC_W+:SRC_W]    = src_par_port;

    src_port_d[FLT_CCP_ILLEGAL*SRC_W+:SRC_W]   = src_ill_port;
    src_trk_d[FLT_CCP_ILLEGAL*TRK_W+:TRK_W]    = src_ill_trk;
    src_line_d[FLT_CCP_ILLEGAL*LINE_W+:LINE_W] = src_ill_line;

    if (sf_rec_i) begin
      src_port_d[FLT_SF_CORR*SRC_W+:SRC_W]     = sf_rec_src_i;
      src_trk_d[FLT_SF_CORR*TRK_W+:TRK_W]      = sf_rec_trk_i;
      src_line_d[FLT_SF_CORR*LINE_W+:LINE_W]   = sf_rec_line_i;
      src_port_d[FLT_SF_UNCORR*SRC_W+:SRC_W]   = sf_rec_src_i;
      src_trk_d[FLT_SF_UNCORR*TRK_W+:TRK_W]    = sf_rec_trk_i;
      src_line_d[FLT_SF_UNCORR*LINE_W+:LINE_W] = sf_rec_line_i;
    end

    src_port_d[FLT_IOP_PROTO*SRC_W+:SRC_W]      = src_iop_port;

    src_trk_d[FLT_MEM_RESP*TRK_W+:TRK_W]        = src_mem_trk;
    src_line_d[FLT_MEM_RESP*LINE_W+:LINE_W]     = src_mem_line;

    src_trk_d[FLT_DIR_STATE*TRK_W+:TRK_W]       = dir_code_valid_i ? dir_code_trk_i : dir_trk_i;
    src_line_d[FLT_DIR_STATE*LINE_W+:LINE_W]    = dir_code_valid_i ? dir_code_line_i : dir_line_i;

    src_port_d[FLT_CCP_TMO*SRC_W+:SRC_W]        = src_tmo_port;

    src_loc_d[FLT_DIR_TAG*FLT_LOC_W+:FLT_LOC_W] = {!dir_tag_line_ok_i, dir_tag_way_i};
    src_line_d[FLT_DIR_TAG*LINE_W+:LINE_W]      = dir_tag_line_i;
  end

  // Numbers of events: every source with a valid has at least one.
  always @* begin
    src_num_d                                       = {(FLT_N * FLT_NUM_W) {1'b0}};
    src_num_d[FLT_CCP_PARITY*FLT_NUM_W+:FLT_NUM_W]  = src_par_num;
    src_num_d[FLT_CCP_ILLEGAL*FLT_NUM_W+:FLT_NUM_W] = src_ill_num;
    src_num_d[FLT_SF_CORR*FLT_NUM_W+:FLT_NUM_W]     = src_one_num;
    src_num_d[FLT_SF_UNCORR*FLT_NUM_W+:FLT_NUM_W]   = src_one_num;
    src_num_d[FLT_MEM_RESP*FLT_NUM_W+:FLT_NUM_W]    = src_mem_num;
    src_num_d[FLT_IOP_PROTO*FLT_NUM_W+:FLT_NUM_W]   = src_iop_num;
    src_num_d[FLT_DIR_STATE*FLT_NUM_W+:FLT_NUM_W]   = src_one_num;
    src_num_d[FLT_CCP_TMO*FLT_NUM_W+:FLT_NUM_W]     = src_tmo_num;
    src_num_d[FLT_DIR_TAG*FLT_NUM_W+:FLT_NUM_W]     = src_one_num;
  end

  // Coherent ports named as the faulty client, per source that has them
  always @* begin
    src_ports_d                               = {(FLT_N * N_CCP) {1'b0}};
    src_ports_d[FLT_CCP_PARITY*N_CCP+:N_CCP]  = src_par_vec;
    src_ports_d[FLT_CCP_ILLEGAL*N_CCP+:N_CCP] = src_ill_vec | src_pe_oh | src_snp_oh;
    src_ports_d[FLT_CCP_TMO*N_CCP+:N_CCP]     = ing_tmo_i;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_valid_q <= {FLT_N{1'b0}};
    end else begin
      src_valid_q <= src_valid_d;
    end
  end

  // Datapath: the records are read only with their valid.
  always @(posedge clk) begin
    src_port_q  <= src_port_d;
    src_trk_q   <= src_trk_d;
    src_loc_q   <= src_loc_d;
    src_line_q  <= src_line_d;
    src_num_q   <= src_num_d;
    src_ports_q <= src_ports_d;
  end

  assign flt_valid_o = src_valid_q;
  assign flt_port_o  = src_port_q;
  assign flt_trk_o   = src_trk_q;
  assign flt_loc_o   = src_loc_q;
  assign flt_line_o  = src_line_q;
  assign flt_num_o   = src_num_q;
  assign flt_ports_o = src_ports_q;

endmodule
