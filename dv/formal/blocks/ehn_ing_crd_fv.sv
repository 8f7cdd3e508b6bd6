// Formal harness of the ingress admission and credit accounting (ehn_ing_crd) at edge-pair's
// sizes (2 ports, 14 request entries): the invariants of ehn_ing_crd_chk (bound by
// dv/assertions/ingress/ehn_ing_bind.sv, as in simulation) under the ingress and client rules
// of doc/units/ingress.rst ("Admission, retry and credit"), written as assumptions on the
// module's inputs. Per port and cycle the ingress retires at most one head: an admission offer
// (one port per cycle, only with the admission flag of its class set), a RETRY (only with that
// flag clear), or a credited request taken or dropped (only while the client holds a credit of
// its class). A tracker free event names a port with a request in the tracker (or the I/O
// bridge). A client has at most CLIENT_TXNS transactions at the home, in the tracker, retried
// and credited: 8 here, fewer than the 64 of its txnid space so that the proof converges, and
// more than REQ_ENTRIES / N_CCP, so that the ports together can fill every entry and the pool.
// Reset is held low in the first cycle; every other input is free.

module ehn_ing_crd_fv (
  clk,
  rst_n,
  cfg_port_weight_i,
  offer_i,
  offer_put_i,
  rty_i,
  rty_put_i,
  crd_use_i,
  crd_rel_i,
  crd_put_i,
  trk_free_valid_i,
  trk_free_src_i,
  irsp_room2_i
);

  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"

  parameter N_CCP = 2;
  parameter REQ_ENTRIES = 14;

  parameter CLIENT_TXNS = 8;

  localparam TXN_W = CCP_TXN_W + 2;
  localparam [TXN_W-1:0] TXN_LIM = CLIENT_TXNS;

  input wire clk;
  input wire rst_n;
  input wire [N_CCP*PORT_WEIGHT_W-1:0] cfg_port_weight_i;
  input wire [N_CCP-1:0] offer_i;
  input wire [N_CCP-1:0] offer_put_i;  // class of the offered head (not an input of the DUT)
  input wire [N_CCP-1:0] rty_i;
  input wire [N_CCP-1:0] rty_put_i;
  input wire [N_CCP-1:0] crd_use_i;
  input wire [N_CCP-1:0] crd_rel_i;
  input wire [N_CCP-1:0] crd_put_i;
  input wire trk_free_valid_i;
  input wire [SRC_W-1:0] trk_free_src_i;
  input wire [N_CCP-1:0] irsp_room2_i;

  wire [N_CCP-1:0] adm_get_ok;
  wire [N_CCP-1:0] adm_put_ok;
  wire [N_CCP-1:0] crd_avail_get;
  wire [N_CCP-1:0] crd_avail_put;
  wire [N_CCP-1:0] crd_wr;
  wire             crd_wr_put;

  ehn_fv_reset u_reset (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ehn_ing_crd #(
    .N_CCP      (N_CCP),
    .REQ_ENTRIES(REQ_ENTRIES)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_port_weight_i(cfg_port_weight_i),
    .offer_i          (offer_i),
    .rty_i            (rty_i),
    .rty_put_i        (rty_put_i),
    .crd_use_i        (crd_use_i),
    .crd_rel_i        (crd_rel_i),
    .crd_put_i        (crd_put_i),
    .trk_free_valid_i (trk_free_valid_i),
    .trk_free_src_i   (trk_free_src_i),
    .irsp_room2_i     (irsp_room2_i),
    .adm_get_ok_o     (adm_get_ok),
    .adm_put_ok_o     (adm_put_ok),
    .crd_avail_get_o  (crd_avail_get),
    .crd_avail_put_o  (crd_avail_put),
    .crd_wr_o         (crd_wr),
    .crd_wr_put_o     (crd_wr_put)
  );

  // The client's view, per port: requests in the tracker, retried requests waiting for a
  // credit and credits held, per class (from the CREDIT writes, crd_wr_o).
  reg f_off;
  always @* begin
    f_off = !rst_n;
  end

  assume property (@(posedge clk) f_off || ((offer_i & (offer_i - 1'b1)) == {N_CCP{1'b0}}));

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_env
      reg [TXN_W-1:0] trk_q;
      reg [TXN_W-1:0] wait_get_q;
      reg [TXN_W-1:0] wait_put_q;
      reg [TXN_W-1:0] held_get_q;
      reg [TXN_W-1:0] held_put_q;
      wire free = trk_free_valid_i && !trk_free_src_i[SRC_IO_B] &&
                  (trk_free_src_i[CCP_PORT_W-1:0] == port);
      wire used = crd_use_i[port] || crd_rel_i[port];
      wire gnt_get = crd_wr[port] && !crd_wr_put;
      wire gnt_put = crd_wr[port] && crd_wr_put;
      wire [TXN_W-1:0] txns = trk_q + wait_get_q + wait_put_q + held_get_q + held_put_q;

      always @(posedge clk) begin
        if (f_off) begin
          trk_q      <= {TXN_W{1'b0}};
          wait_get_q <= {TXN_W{1'b0}};
          wait_put_q <= {TXN_W{1'b0}};
          held_get_q <= {TXN_W{1'b0}};
          held_put_q <= {TXN_W{1'b0}};
        end else begin
          trk_q      <= trk_q + (offer_i[port] || crd_use_i[port]) - free;
          wait_get_q <= wait_get_q + (rty_i[port] && !rty_put_i[port]) - gnt_get;
          wait_put_q <= wait_put_q + (rty_i[port] && rty_put_i[port]) - gnt_put;
          held_get_q <= held_get_q + gnt_get - (used && !crd_put_i[port]);
          held_put_q <= held_put_q + gnt_put - (used && crd_put_i[port]);
        end
      end

      // One head retired per port and cycle.
      assume property (@(posedge clk) f_off ||
                       ((offer_i[port] + rty_i[port] + crd_use_i[port] + crd_rel_i[port]) <= 1));
      // An offer only with the admission flag of its class; a RETRY only without it.
      assume property (@(posedge clk) f_off || !offer_i[port] ||
                       (offer_put_i[port] ? adm_put_ok[port] : adm_get_ok[port]));
      assume property (@(posedge clk) f_off || !rty_i[port] ||
                       !(rty_put_i[port] ? adm_put_ok[port] : adm_get_ok[port]));
      // A credited request only while the client holds a credit of its class.
      assume property (@(posedge clk) f_off || !used ||
                       (crd_put_i[port] ? (held_put_q != 0) : (held_get_q != 0)));
      // A free event only for a request in the tracker.
      assume property (@(posedge clk) f_off || !free || (trk_q != 0));
      // At most CLIENT_TXNS transactions of the client at the home.
      assume property (@(posedge clk) f_off || !(offer_i[port] || rty_i[port]) || (txns < TXN_LIM));
    end
  endgenerate

endmodule
