// ehn_axi4_chk: AXI4 protocol checker for one port, master or slave side (the memory master
// ports and the I/O slave ports). Checked: valid held until ready and the payload stable on
// AW, W, B, AR and R; AxSIZE within the data width, no reserved burst type, FIXED at most
// 16 beats, WRAP of 2, 4, 8 or 16 beats from a size-aligned address, INCR not crossing 4 KiB;
// WLAST on beat AWLEN+1 of each write (W bursts follow AW order); B only for a write whose
// address and last data beat have both been accepted; R only for an ID with a read
// outstanding and RLAST on beat ARLEN+1 of the oldest read of that ID.
// MASTER_RULES = 0 (an I/O slave port, whose answers to illegal bursts and to a WLAST that
// disagrees with AWLEN are specified): the master's burst-form and WLAST rules are not
// asserted, and a W burst ends on beat AWLEN+1 of its AW, as the slave frames it.
// Tracking limits (checker only): AW_DEPTH writes between AW and their last W beat, RD_DEPTH
// reads outstanding per ID; exceeding one fires ax_chk_depth. W beats that arrive before
// their AW are counted for B but their WLAST is not checked against AWLEN.
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q): before it,
// under random initial state, rst_n and the checker's registers hold arbitrary values.
// Latency: none (checker only). Handshakes: observes the five channels.

module ehn_axi4_chk #(
  parameter ID_W         = 8,
  parameter ADDR_W       = 40,
  parameter DATA_W       = 256,
  parameter USER_W       = 1,    // AWUSER width (tie to 0 where the port has none)
  parameter AW_DEPTH     = 32,   // writes tracked from AW to last W
  parameter RD_DEPTH     = 4,    // reads tracked per ID
  parameter MASTER_RULES = 1     // 1: assert the master's burst-form and WLAST rules
) (
  input wire                clk,
  input wire                rst_n,
  // write address
  input wire [    ID_W-1:0] awid,
  input wire [  ADDR_W-1:0] awaddr,
  input wire [         7:0] awlen,
  input wire [         2:0] awsize,
  input wire [         1:0] awburst,
  input wire                awlock,
  input wire [         3:0] awcache,
  input wire [         2:0] awprot,
  input wire [         3:0] awqos,
  input wire [  USER_W-1:0] awuser,
  input wire                awvalid,
  input wire                awready,
  // write data
  input wire [  DATA_W-1:0] wdata,
  input wire [DATA_W/8-1:0] wstrb,
  input wire                wlast,
  input wire                wvalid,
  input wire                wready,
  // write response
  input wire [    ID_W-1:0] bid,
  input wire [         1:0] bresp,
  input wire                bvalid,
  input wire                bready,
  // read address
  input wire [    ID_W-1:0] arid,
  input wire [  ADDR_W-1:0] araddr,
  input wire [         7:0] arlen,
  input wire [         2:0] arsize,
  input wire [         1:0] arburst,
  input wire                arlock,
  input wire [         3:0] arcache,
  input wire [         2:0] arprot,
  input wire [         3:0] arqos,
  input wire                arvalid,
  input wire                arready,
  // read data
  input wire [    ID_W-1:0] rid,
  input wire [  DATA_W-1:0] rdata,
  input wire [         1:0] rresp,
  input wire                rlast,
  input wire                rvalid,
  input wire                rready
);

  localparam N_ID = 1 << ID_W;
  localparam integer MAX_SIZE_I = $clog2(DATA_W / 8);
  localparam [2:0] MAX_SIZE = MAX_SIZE_I[2:0];
  localparam AWP_W = $clog2(AW_DEPTH);
  localparam RDP_W = (RD_DEPTH > 1) ? $clog2(RD_DEPTH) : 1;
  localparam CNT_W = 16;
  localparam [RDP_W:0] RD_FULL = RD_DEPTH;
  localparam [CNT_W-1:0] AW_FULL = AW_DEPTH;
  localparam AW_PAY_W = ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + USER_W;
  localparam W_PAY_W = DATA_W + DATA_W / 8 + 1;
  localparam B_PAY_W = ID_W + 2;
  localparam AR_PAY_W = ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4;
  localparam R_PAY_W = ID_W + DATA_W + 2 + 1;
  localparam [1:0] BURST_FIXED = 2'd0;
  generate
    if ((1 << RDP_W) != RD_DEPTH || (1 << AWP_W) != AW_DEPTH) begin : g_bad_depth
      $error("ehn_axi4_chk: RD_DEPTH and AW_DEPTH must be powers of 2, at least 2");
    end
  endgenerate
  localparam [1:0] BURST_INCR = 2'd1;
  localparam [1:0] BURST_WRAP = 2'd2;

  wire [AW_PAY_W-1:0] aw_pay = {
    awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser
  };
  wire [W_PAY_W-1:0] w_pay = {wdata, wstrb, wlast};
  wire [B_PAY_W-1:0] b_pay = {bid, bresp};
  wire [AR_PAY_W-1:0] ar_pay = {
    arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos
  };
  wire [R_PAY_W-1:0] r_pay = {rid, rdata, rresp, rlast};
  wire aw_xfer = awvalid && awready;
  wire w_xfer = wvalid && wready;
  wire b_xfer = bvalid && bready;
  wire ar_xfer = arvalid && arready;
  wire r_xfer = rvalid && rready;

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset, while the
  // checker's own registers below still hold arbitrary values.
  reg chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Handshake stability on all five channels
  // -------------------------------------------------------------------------
  reg                aw_stall_q;
  reg                w_stall_q;
  reg                b_stall_q;
  reg                ar_stall_q;
  reg                r_stall_q;
  reg [AW_PAY_W-1:0] aw_pay_q;
  reg [ W_PAY_W-1:0] w_pay_q;
  reg [ B_PAY_W-1:0] b_pay_q;
  reg [AR_PAY_W-1:0] ar_pay_q;
  reg [ R_PAY_W-1:0] r_pay_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_stall_q <= 1'b0;
      w_stall_q  <= 1'b0;
      b_stall_q  <= 1'b0;
      ar_stall_q <= 1'b0;
      r_stall_q  <= 1'b0;
    end else begin
      aw_stall_q <= awvalid && !awready;
      w_stall_q  <= wvalid && !wready;
      b_stall_q  <= bvalid && !bready;
      ar_stall_q <= arvalid && !arready;
      r_stall_q  <= rvalid && !rready;
    end
  end

  always @(posedge clk) begin
    aw_pay_q <= aw_pay;
    w_pay_q  <= w_pay;
    b_pay_q  <= b_pay;
    ar_pay_q <= ar_pay;
    r_pay_q  <= r_pay;
  end

  axi_aw_stable :
  assert property (@(posedge clk) chk_off || !aw_stall_q || (awvalid && aw_pay == aw_pay_q))
  else $error("%m: AWVALID dropped or AW payload changed before AWREADY");
  axi_w_stable :
  assert property (@(posedge clk) chk_off || !w_stall_q || (wvalid && w_pay == w_pay_q))
  else $error("%m: WVALID dropped or W payload changed before WREADY");
  axi_b_stable :
  assert property (@(posedge clk) chk_off || !b_stall_q || (bvalid && b_pay == b_pay_q))
  else $error("%m: BVALID dropped or B payload changed before BREADY");
  axi_ar_stable :
  assert property (@(posedge clk) chk_off || !ar_stall_q || (arvalid && ar_pay == ar_pay_q))
  else $error("%m: ARVALID dropped or AR payload changed before ARREADY");
  axi_r_stable :
  assert property (@(posedge clk) chk_off || !r_stall_q || (rvalid && r_pay == r_pay_q))
  else $error("%m: RVALID dropped or R payload changed before RREADY");

  // -------------------------------------------------------------------------
  // Burst legality (AW and AR alike)
  // -------------------------------------------------------------------------
  // only the 4 KiB page offset of the address matters
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic burst_ok(input [ADDR_W-1:0] addr, input [7:0] len, input [2:0] size,
                              input [1:0] burst);
    reg [17:0] bytes;
    reg [17:0] start;
    reg [17:0] align;
    begin
      bytes = ({10'd0, len} + 18'd1) << size;
      align = (18'd1 << size) - 18'd1;
      start = {6'd0, addr[11:0]} & ~align;
      burst_ok = (size <= MAX_SIZE) && (burst != 2'd3)
                 && (burst != BURST_FIXED || len <= 8'd15)
                 && (burst != BURST_WRAP || ((len == 8'd1 || len == 8'd3 || len == 8'd7
                                              || len == 8'd15)
                                             && ({6'd0, addr[11:0]} & align) == 18'd0))
                 && (burst != BURST_INCR || start + bytes <= 18'h1000);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  axi_aw_burst_legal :
  assert property (@(posedge clk) chk_off || !MASTER_RULES || !awvalid || burst_ok(
      awaddr, awlen, awsize, awburst
  ))
  else
    $error(
        "%m: illegal AW burst addr 0x%0h len %0d size %0d burst %0d", awaddr, awlen, awsize, awburst
    );
  axi_ar_burst_legal :
  assert property (@(posedge clk) chk_off || !MASTER_RULES || !arvalid || burst_ok(
      araddr, arlen, arsize, arburst
  ))
  else
    $error(
        "%m: illegal AR burst addr 0x%0h len %0d size %0d burst %0d", araddr, arlen, arsize, arburst
    );

  // -------------------------------------------------------------------------
  // Write tracking: AW order, W beats, B credits per ID
  // -------------------------------------------------------------------------
  reg [ID_W-1:0] aw_id_q[0:AW_DEPTH-1];
  reg [7:0] aw_len_q[0:AW_DEPTH-1];
  reg [CNT_W-1:0] aw_cnt_q;  // AWs accepted
  reg [CNT_W-1:0] wl_cnt_q;  // W bursts completed (WLAST accepted)
  reg [7:0] w_beat_q;  // beats of the current W burst
  reg [CNT_W-1:0] b_cred_q[0:N_ID-1];
  wire [AWP_W-1:0] wl_idx = wl_cnt_q[AWP_W-1:0];
  wire w_end;  // the beat that ends its W burst (declared here, assigned below)
  wire wl_xfer = w_xfer && w_end;
  // AWs accepted whose data is not yet complete (AXI4 also lets W run ahead of AW)
  wire aw_first = $signed(aw_cnt_q - wl_cnt_q) > 0;
  // the current W burst's AW is known: accepted before, or in this cycle
  wire w_has_aw = aw_first || (aw_xfer && aw_cnt_q == wl_cnt_q);
  wire [7:0] w_len = aw_first ? aw_len_q[wl_idx] : awlen;
  // A master ends a burst with WLAST; a slave port framing by AWLEN ends it on beat AWLEN+1
  // once its AW is known.
  assign w_end = (MASTER_RULES || !w_has_aw) ? wlast : (w_beat_q == w_len);
  // a write earns its B credit in the cycle both its AW and its last W beat are in;
  // at most one write completes per cycle
  wire                cred_v = aw_first ? wl_xfer : (aw_xfer && (aw_cnt_q != wl_cnt_q || wl_xfer));
  wire    [ ID_W-1:0] cred_id = aw_first ? aw_id_q[wl_idx] : awid;
  integer             k;
  wire    [CNT_W-1:0] b_cred_bid = b_cred_q[bid];  // read as a wire for formal tools

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_cnt_q <= {CNT_W{1'b0}};
      wl_cnt_q <= {CNT_W{1'b0}};
      w_beat_q <= 8'd0;
      for (k = 0; k < N_ID; k = k + 1) begin
        b_cred_q[k] <= {CNT_W{1'b0}};
      end
    end else begin
      if (aw_xfer) begin
        aw_cnt_q <= aw_cnt_q + 1'b1;
      end
      if (w_xfer) begin
        w_beat_q <= w_end ? 8'd0 : w_beat_q + 8'd1;
      end
      if (wl_xfer) begin
        wl_cnt_q <= wl_cnt_q + 1'b1;
      end
      for (k = 0; k < N_ID; k = k + 1) begin
        b_cred_q[k] <= b_cred_q[k] + {{(CNT_W - 1){1'b0}}, cred_v && cred_id == k[ID_W-1:0]}
                       - {{(CNT_W - 1){1'b0}}, b_xfer && bid == k[ID_W-1:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (aw_xfer) begin
      aw_id_q[aw_cnt_q[AWP_W-1:0]]  <= awid;
      aw_len_q[aw_cnt_q[AWP_W-1:0]] <= awlen;
    end
  end

  axi_wlast_len :
  assert property (@(posedge clk)
      chk_off || !MASTER_RULES || !wvalid || !w_has_aw || wlast == (w_beat_q == w_len))
  else $error("%m: WLAST %0d on beat %0d of a burst of AWLEN %0d", wlast, w_beat_q, w_len);

  axi_b_after_write :
  assert property (@(posedge clk) chk_off || !bvalid || b_cred_bid != {CNT_W{1'b0}})
  else $error("%m: B for ID %0d before the write's address and last data beat", bid);

  // -------------------------------------------------------------------------
  // Read tracking: per-ID order of outstanding reads, R beats
  // -------------------------------------------------------------------------
  reg  [      7:0] rd_len_q                              [0:N_ID*RD_DEPTH-1];
  reg  [RDP_W-1:0] rd_wp_q                               [         0:N_ID-1];
  reg  [RDP_W-1:0] rd_rp_q                               [         0:N_ID-1];
  reg  [  RDP_W:0] rd_cnt_q                              [         0:N_ID-1];
  reg  [      7:0] rd_beat_q                             [         0:N_ID-1];
  wire [      7:0] r_len = rd_len_q[{rid, rd_rp_q[rid]}];
  // array reads as wires: the assertions below take plain signals (formal tools need it)
  wire [  RDP_W:0] rd_cnt_rid = rd_cnt_q[rid];
  wire [  RDP_W:0] rd_cnt_arid = rd_cnt_q[arid];
  wire [      7:0] rd_beat_rid = rd_beat_q[rid];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < N_ID; k = k + 1) begin
        rd_wp_q[k]   <= {RDP_W{1'b0}};
        rd_rp_q[k]   <= {RDP_W{1'b0}};
        rd_cnt_q[k]  <= {(RDP_W + 1) {1'b0}};
        rd_beat_q[k] <= 8'd0;
      end
    end else begin
      if (ar_xfer) begin
        rd_len_q[{arid, rd_wp_q[arid]}] <= arlen;
        rd_wp_q[arid]                   <= rd_wp_q[arid] + 1'b1;  // RD_DEPTH is a power of 2
      end
      if (r_xfer) begin
        rd_beat_q[rid] <= rlast ? 8'd0 : rd_beat_q[rid] + 8'd1;
        if (rlast) begin
          rd_rp_q[rid] <= rd_rp_q[rid] + 1'b1;
        end
      end
      if (ar_xfer && !(r_xfer && rlast && rid == arid)) begin
        rd_cnt_q[arid] <= rd_cnt_q[arid] + 1'b1;
      end
      if (r_xfer && rlast && !(ar_xfer && rid == arid)) begin
        rd_cnt_q[rid] <= rd_cnt_q[rid] - 1'b1;
      end
    end
  end

  axi_r_outstanding :
  assert property (@(posedge clk) chk_off || !rvalid || rd_cnt_rid != {(RDP_W + 1) {1'b0}})
  else $error("%m: R for ID %0d with no read outstanding", rid);

  axi_rlast_len :
  assert property (@(posedge clk)
      chk_off || !rvalid || rd_cnt_rid == {(RDP_W + 1){1'b0}}
      || rlast == (rd_beat_rid == r_len))
  else $error("%m: RLAST %0d on beat %0d of ID %0d, ARLEN %0d", rlast, rd_beat_rid, rid, r_len);

  ax_chk_depth :
  assert property (@(posedge clk)
      chk_off || !((ar_xfer && rd_cnt_arid == RD_FULL)
                  || (aw_xfer && aw_cnt_q - wl_cnt_q == AW_FULL)))
  else $error("%m: checker tracking depth exceeded (raise RD_DEPTH or AW_DEPTH)");

endmodule
