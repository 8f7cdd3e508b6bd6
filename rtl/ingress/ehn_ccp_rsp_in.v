// ehn_ccp_rsp_in: client-to-home RSP intake of every coherent port.
// Each port is always ready out of reset (responses must drain). A message is checked for
// even parity over {opcode, hid}, a legal opcode and hid < TRK_DEPTH: RSPC_COMP_ACK becomes a
// registered one-cycle comp_valid_o pulse with comp_trk_o, RSPC_INV_ACK and RSPC_SNP_ACK a
// registered snp_rsp_valid_o pulse with opcode and entry. A message with bad parity, an
// opcode 3 to 7 or a hid >= TRK_DEPTH is dropped and pulses flt_parity_o or flt_illegal_o
// (OR over ports) and the port's bit of flt_crsp_parity_o or flt_crsp_illegal_o.
// Latency: handshake in cycle t, event pulse in cycle t+1. One message per port per cycle.
// Handshakes: crsp is valid/ready with a registered ready; every output is an event.

module ehn_ccp_rsp_in (
  clk,
  rst_n,
  ccp_crsp_valid_i,
  ccp_crsp_ready_o,
  ccp_crsp_opcode_i,
  ccp_crsp_hid_i,
  ccp_crsp_par_i,
  comp_valid_o,
  comp_trk_o,
  snp_rsp_valid_o,
  snp_rsp_opcode_o,
  snp_rsp_trk_o,
  flt_parity_o,
  flt_illegal_o,
  flt_crsp_parity_o,
  flt_crsp_illegal_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam CRSP_W = CCP_RSP_OPC_W + CCP_HID_W;  // fields covered by the parity bit

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Coherent ports: RSP, client to home
  input wire [N_CCP-1:0] ccp_crsp_valid_i;
  output wire [N_CCP-1:0] ccp_crsp_ready_o;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] ccp_crsp_opcode_i;
  input wire [N_CCP*CCP_HID_W-1:0] ccp_crsp_hid_i;
  input wire [N_CCP-1:0] ccp_crsp_par_i;
  // Completions, to the tracker
  output wire [N_CCP-1:0] comp_valid_o;
  output wire [N_CCP*TRK_W-1:0] comp_trk_o;
  // Snoop answers, to snoop collection
  output wire [N_CCP-1:0] snp_rsp_valid_o;
  output wire [N_CCP*CCP_RSP_OPC_W-1:0] snp_rsp_opcode_o;
  output wire [N_CCP*TRK_W-1:0] snp_rsp_trk_o;
  // Fault events: registered one-cycle pulses, OR over ports and per port (bit n = port n)
  output wire flt_parity_o;
  output wire flt_illegal_o;
  output wire [N_CCP-1:0] flt_crsp_parity_o;
  output wire [N_CCP-1:0] flt_crsp_illegal_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_ccp_rsp_in: N_CCP must be 1 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_ccp_rsp_in: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // Ready is a register that rises in the first cycle after reset and stays high.
  wire crsp_ready_d;
  reg  crsp_ready_q;

  assign crsp_ready_d = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crsp_ready_q <= 1'b0;
    end else begin
      crsp_ready_q <= crsp_ready_d;
    end
  end

  wire [N_CCP-1:0] crsp_par_err;
  wire [N_CCP-1:0] crsp_ill_err;

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      wire [CCP_RSP_OPC_W-1:0] opcode;
      wire [    CCP_HID_W-1:0] hid;
      wire                     take;
      wire                     par_calc;
      wire                     hid_range_err;
      wire                     is_comp;
      wire                     is_snp;
      wire                     good;
      wire                     comp_valid_d;
      wire                     snp_valid_d;
      reg                      comp_valid_q;
      reg                      snp_valid_q;
      reg  [        TRK_W-1:0] comp_trk_q;
      reg  [        TRK_W-1:0] snp_trk_q;
      reg  [CCP_RSP_OPC_W-1:0] snp_opcode_q;

      assign opcode = ccp_crsp_opcode_i[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W];
      assign hid    = ccp_crsp_hid_i[port*CCP_HID_W+:CCP_HID_W];
      assign take   = ccp_crsp_valid_i[port] && crsp_ready_q;

      ehn_parity #(
        .WIDTH(CRSP_W)
      ) u_par (
        .data_i({opcode, hid}),
        .par_o (par_calc)
      );

      // hid bits above the tracker index must be zero.
      if (TRK_W < CCP_HID_W) begin : g_hid_chk
        assign hid_range_err = hid[CCP_HID_W-1:TRK_W] != {(CCP_HID_W - TRK_W) {1'b0}};
      end else begin : g_hid_full
        assign hid_range_err = 1'b0;
      end

      assign is_comp = opcode == RSPC_COMP_ACK;
      assign is_snp = (opcode == RSPC_INV_ACK) || (opcode == RSPC_SNP_ACK);
      assign crsp_par_err[port] = take && (par_calc != ccp_crsp_par_i[port]);
      assign crsp_ill_err[port] = take && !crsp_par_err[port] &&
                                  (hid_range_err || (!is_comp && !is_snp));
      assign good = take && !crsp_par_err[port] && !crsp_ill_err[port];
      assign comp_valid_d = good && is_comp;
      assign snp_valid_d = good && is_snp;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          comp_valid_q <= 1'b0;
          snp_valid_q  <= 1'b0;
        end else begin
          comp_valid_q <= comp_valid_d;
          snp_valid_q  <= snp_valid_d;
        end
      end

      // Datapath registers: written only with their event, meaningful only with it.
      always @(posedge clk) begin
        if (comp_valid_d) begin
          comp_trk_q <= hid[TRK_W-1:0];
        end
      end

      always @(posedge clk) begin
        if (snp_valid_d) begin
          snp_trk_q    <= hid[TRK_W-1:0];
          snp_opcode_q <= opcode;
        end
      end

      assign ccp_crsp_ready_o[port]                              = crsp_ready_q;
      assign comp_valid_o[port]                                  = comp_valid_q;
      assign comp_trk_o[port*TRK_W+:TRK_W]                       = comp_trk_q;
      assign snp_rsp_valid_o[port]                               = snp_valid_q;
      assign snp_rsp_opcode_o[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W] = snp_opcode_q;
      assign snp_rsp_trk_o[port*TRK_W+:TRK_W]                    = snp_trk_q;
    end
  endgenerate

  wire             flt_parity_d;
  wire             flt_illegal_d;
  reg              flt_parity_q;
  reg              flt_illegal_q;
  reg  [N_CCP-1:0] flt_par_vec_q;
  reg  [N_CCP-1:0] flt_ill_vec_q;

  assign flt_parity_d  = |crsp_par_err;
  assign flt_illegal_d = |crsp_ill_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_parity_q  <= 1'b0;
      flt_illegal_q <= 1'b0;
      flt_par_vec_q <= {N_CCP{1'b0}};
      flt_ill_vec_q <= {N_CCP{1'b0}};
    end else begin
      flt_parity_q  <= flt_parity_d;
      flt_illegal_q <= flt_illegal_d;
      flt_par_vec_q <= crsp_par_err;
      flt_ill_vec_q <= crsp_ill_err;
    end
  end

  assign flt_parity_o       = flt_parity_q;
  assign flt_illegal_o      = flt_illegal_q;
  assign flt_crsp_parity_o  = flt_par_vec_q;
  assign flt_crsp_illegal_o = flt_ill_vec_q;

endmodule
