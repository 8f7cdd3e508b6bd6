// ehn_apb4_chk: APB4 protocol checker for one requester/completer pair. Checked: PENABLE only
// with PSEL; a setup cycle (PSEL, no PENABLE) is followed by an access cycle; an access cycle
// without PREADY is followed by another; PADDR, PWRITE, PWDATA, PSTRB and PPROT stable from
// setup to the end of the access; PENABLE low after a completed access; PSTRB zero on reads;
// PREADY, and PSLVERR and (reads) PRDATA in the completing cycle, known; with MAX_WAIT > 0
// an access completes within MAX_WAIT wait cycles.
// Checks start at the first rising PCLK that samples PRESETn low (chk_rst_seen_q): before it,
// under random initial state, PRESETn and the checker's registers hold arbitrary values.
// Latency: none (checker only). Handshakes: observes the APB4 signals.

module ehn_apb4_chk #(
  parameter ADDR_W   = 12,
  parameter DATA_W   = 32,
  parameter MAX_WAIT = 0    // 0: no bound on PREADY
) (
  input wire                pclk,
  input wire                presetn,
  input wire                psel,
  input wire                penable,
  input wire                pwrite,
  input wire [  ADDR_W-1:0] paddr,
  input wire [  DATA_W-1:0] pwdata,
  input wire [DATA_W/8-1:0] pstrb,
  input wire [         2:0] pprot,
  input wire [  DATA_W-1:0] prdata,
  input wire                pready,
  input wire                pslverr
);

  localparam PAY_W = 1 + ADDR_W + DATA_W + DATA_W / 8 + 3;

  wire [PAY_W-1:0] pay = {pwrite, paddr, pwdata, pstrb, pprot};
  wire             setup = psel && !penable;
  wire             access = psel && penable;

  // Set at the first rising pclk that samples presetn low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset, while the
  // checker's own registers below still hold arbitrary values.
  reg              chk_rst_seen_q;
  wire             chk_off = !presetn || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge pclk) begin
    if (!presetn) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  reg             setup_q;  // previous cycle was a setup cycle
  reg             wait_q;  // previous cycle was an access cycle without PREADY
  reg             done_q;  // previous cycle completed an access
  reg [     15:0] wait_cnt_q;  // wait cycles of the current access
  reg [PAY_W-1:0] pay_q;

  always @(posedge pclk) begin
    if (!presetn) begin
      setup_q    <= 1'b0;
      wait_q     <= 1'b0;
      done_q     <= 1'b0;
      wait_cnt_q <= 16'd0;
    end else begin
      setup_q    <= setup;
      wait_q     <= access && !pready;
      done_q     <= access && pready;
      wait_cnt_q <= (access && !pready) ? wait_cnt_q + 16'd1 : 16'd0;
    end
  end

  always @(posedge pclk) begin
    pay_q <= pay;
  end

  apb_enable_with_sel :
  assert property (@(posedge pclk) chk_off || !penable || psel)
  else $error("%m: PENABLE without PSEL");

  apb_setup_then_access :
  assert property (@(posedge pclk) chk_off || !setup_q || access)
  else $error("%m: setup cycle not followed by an access cycle");

  apb_wait_holds_access :
  assert property (@(posedge pclk) chk_off || !wait_q || access)
  else $error("%m: access abandoned before PREADY");

  apb_payload_stable :
  assert property (@(posedge pclk) chk_off || !(setup_q || wait_q) || pay == pay_q)
  else $error("%m: address, control or write data changed during an access");

  apb_enable_drops :
  assert property (@(posedge pclk) chk_off || !done_q || !penable)
  else $error("%m: PENABLE still high after a completed access");

  apb_read_strb_zero :
  assert property (@(posedge pclk) chk_off || !psel || pwrite || pstrb == {(DATA_W / 8) {1'b0}})
  else $error("%m: PSTRB set on a read");

  // Unknown values exist only in four-state simulation; formal tools do not take $isunknown.
`ifndef FORMAL
  apb_ready_known :
  assert property (@(posedge pclk) chk_off || !access || !$isunknown(pready))
  else $error("%m: PREADY unknown in an access cycle");

  apb_resp_known :
  assert property (@(posedge pclk) chk_off || !(access && pready) || (!$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  ))))
  else $error("%m: PSLVERR or PRDATA unknown when the access completes");
`endif

  generate
    if (MAX_WAIT > 0) begin : g_wait
      apb_wait_bound :
      assert property (@(posedge pclk) chk_off || wait_cnt_q <= MAX_WAIT)
      else $error("%m: access waited more than %0d cycles for PREADY", MAX_WAIT);
    end
  endgenerate

endmodule
