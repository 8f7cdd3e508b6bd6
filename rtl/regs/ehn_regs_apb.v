// ehn_regs_apb: APB4 slave side of the register block (apb_pclk domain).
// The first cycle of a transfer that has PSEL high (its setup phase) captures PWRITE, PADDR,
// PWDATA and PSTRB into registers. The captured request is offered on req_* (valid/ready,
// to the request crossing); once taken, the response is awaited on rsp_* (from the response
// crossing) and captured. PREADY then rises (registered) with PRDATA and PSLVERR from the
// captured response, and the transfer ends when the access phase sees it. PREADY is low in
// every other cycle, so a transfer lasts until its response has crossed back.
// The request registers stay unchanged from capture until the response arrives, so the
// payload seen by the crossing is stable for the whole handshake. PPROT is not decoded.
// Handshakes: APB4 (PSEL, PENABLE, PREADY); valid/ready toward the crossings.

module ehn_regs_apb (
  apb_pclk,
  apb_rst_n,
  apb_psel_i,
  apb_penable_i,
  apb_pwrite_i,
  apb_paddr_i,
  apb_pwdata_i,
  apb_pstrb_i,
  apb_pprot_i,
  apb_prdata_o,
  apb_pready_o,
  apb_pslverr_o,
  req_valid_o,
  req_ready_i,
  req_data_o,
  rsp_valid_i,
  rsp_ready_o,
  rsp_data_i
);

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STRB_W = REG_DATA_W / 8;
  localparam REQ_W = 1 + REG_ADDR_W + REG_DATA_W + STRB_W;  // {write, addr, wdata, strb}
  localparam RSP_W = 1 + REG_DATA_W;  // {err, rdata}

  // Transfer states
  localparam AP_ST_W = 2;
  localparam [AP_ST_W-1:0] AP_IDLE = 2'd0;  // no transfer held
  localparam [AP_ST_W-1:0] AP_REQ = 2'd1;  // request offered to the request crossing
  localparam [AP_ST_W-1:0] AP_WAIT = 2'd2;  // waiting for the response crossing
  localparam [AP_ST_W-1:0] AP_DONE = 2'd3;  // PREADY high, waiting for the access phase

  // APB clock and reset
  input wire apb_pclk;
  input wire apb_rst_n;
  // APB4 slave
  input wire apb_psel_i;
  input wire apb_penable_i;
  input wire apb_pwrite_i;
  input wire [REG_ADDR_W-1:0] apb_paddr_i;
  input wire [REG_DATA_W-1:0] apb_pwdata_i;
  input wire [STRB_W-1:0] apb_pstrb_i;
  input wire [2:0] apb_pprot_i;
  output wire [REG_DATA_W-1:0] apb_prdata_o;
  output wire apb_pready_o;
  output wire apb_pslverr_o;
  // Request toward the core domain
  output wire req_valid_o;
  input wire req_ready_i;
  output wire [REQ_W-1:0] req_data_o;
  // Response from the core domain
  input wire rsp_valid_i;
  output wire rsp_ready_o;
  input wire [RSP_W-1:0] rsp_data_i;

  reg  [AP_ST_W-1:0] ap_state_q;
  reg  [AP_ST_W-1:0] ap_state_d;
  reg  [  REQ_W-1:0] ap_req_q;
  reg  [  RSP_W-1:0] ap_rsp_q;
  wire               ap_capture;
  wire               ap_rsp_take;

  assign ap_capture  = (ap_state_q == AP_IDLE) && apb_psel_i;
  assign ap_rsp_take = (ap_state_q == AP_WAIT) && rsp_valid_i;

  always @* begin
    ap_state_d = ap_state_q;
    case (ap_state_q)
      AP_IDLE: begin
        if (apb_psel_i) begin
          ap_state_d = AP_REQ;
        end
      end
      AP_REQ: begin
        if (req_ready_i) begin
          ap_state_d = AP_WAIT;
        end
      end
      AP_WAIT: begin
        if (rsp_valid_i) begin
          ap_state_d = AP_DONE;
        end
      end
      default: begin
        // AP_DONE: the access phase with PREADY high ends the transfer.
        if (apb_psel_i && apb_penable_i) begin
          ap_state_d = AP_IDLE;
        end
      end
    endcase
  end

  always @(posedge apb_pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      ap_state_q <= AP_IDLE;
    end else begin
      ap_state_q <= ap_state_d;
    end
  end

  // Datapath: request held from capture to response, response held until the next capture.
  always @(posedge apb_pclk) begin
    if (ap_capture) begin
      ap_req_q <= {apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i};
    end
  end

  always @(posedge apb_pclk) begin
    if (ap_rsp_take) begin
      ap_rsp_q <= rsp_data_i;
    end
  end

  assign req_valid_o   = (ap_state_q == AP_REQ);
  assign req_data_o    = ap_req_q;
  assign rsp_ready_o   = (ap_state_q == AP_WAIT);
  assign apb_pready_o  = (ap_state_q == AP_DONE);
  assign apb_prdata_o  = ap_rsp_q[REG_DATA_W-1:0];
  assign apb_pslverr_o = (ap_state_q == AP_DONE) && ap_rsp_q[REG_DATA_W];

  // PPROT carries no meaning for this register map (no secure or privileged registers).
  wire ap_unused;
  assign ap_unused = ^apb_pprot_i;

endmodule
