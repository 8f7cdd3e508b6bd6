// ehn_snp_chk: invariants of snoop issue (ehn_snp), bound to every instance (ehn_snp_bind.sv).
// Checked: no snoop is pushed into a full queue (an action that found its queue full would
// lose a snoop); every action with snoops comes SF_LAT+1 cycles after a cycle with space_ok
// high (the premise of the queue reserve: the tracker takes lookups only while it is high);
// actions carry a legal forward kind, a forwarded port below N_CCP, and no Inv to the port
// they forward to; the relay take is one-hot or zero and names an entry with a relay.
// Each property is a clocked assertion of one expression, the form that Verilator checks and
// that Yosys/sby can prove. Checks start at the first rising clk that samples rst_n low
// (chk_rst_seen_q): before it, under random initial state, the registers are arbitrary.

module ehn_snp_chk #(
  parameter N_CCP     = 8,
  parameter TRK_DEPTH = 128,
  parameter SF_LAT    = 3,
  parameter FWD_W     = 2,    // forward kind (SNPK_W)
  parameter PORT_W    = 4     // port index (CCP_PORT_W)
) (
  input wire                 clk,
  input wire                 rst_n,
  input wire                 act_valid_i,
  input wire [    FWD_W-1:0] act_fwd_i,
  input wire [   PORT_W-1:0] act_fwd_port_i,
  input wire [    N_CCP-1:0] act_inv_mask_i,
  input wire [    N_CCP-1:0] push_i,
  input wire [    N_CCP-1:0] push_ready_i,
  input wire                 space_ok_i,
  input wire [TRK_DEPTH-1:0] rly_req_i,
  input wire [TRK_DEPTH-1:0] rly_take_i
);

  localparam [FWD_W-1:0] FWD_NONE = 0;  // SNPK_NONE
  localparam [FWD_W-1:0] FWD_GETM = 2;  // SNPK_FWD_GETM, the largest legal kind
  localparam HIST_W = SF_LAT + 1;

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset.
  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  // space_ok of the last HIST_W cycles; bit HIST_W-1 is the cycle in which the lookup of
  // this cycle's action was taken.
  reg [HIST_W-1:0] chk_space_hist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_space_hist_q <= {HIST_W{1'b0}};
    end else begin
      chk_space_hist_q <= {chk_space_hist_q[HIST_W-2:0], space_ok_i};
    end
  end

  wire chk_fwd = act_valid_i && (act_fwd_i != FWD_NONE);
  wire chk_snoops = act_valid_i && ((act_fwd_i != FWD_NONE) || (act_inv_mask_i != {N_CCP{1'b0}}));
  wire [N_CCP-1:0] chk_fwd_oh = {{(N_CCP - 1) {1'b0}}, 1'b1} << act_fwd_port_i;

  snp_push_not_full :
  assert property (@(posedge clk) chk_off || ((push_i & ~push_ready_i) == {N_CCP{1'b0}}))
  else $error("ehn_snp_chk: snoop pushed into a full queue (space_ok reserve too small)");

  snp_act_after_space_ok :
  assert property (@(posedge clk) chk_off || !chk_snoops || chk_space_hist_q[HIST_W-1])
  else $error("ehn_snp_chk: action with snoops whose lookup was taken without space_ok");

  snp_act_fwd_legal :
  assert property (@(posedge clk) chk_off || !act_valid_i || (act_fwd_i <= FWD_GETM))
  else $error("ehn_snp_chk: illegal forward kind");

  snp_act_fwd_port :
  assert property (@(posedge clk) chk_off || !chk_fwd || (32'(act_fwd_port_i) < N_CCP))
  else $error("ehn_snp_chk: forward to a port that does not exist");

  snp_act_fwd_no_inv :
  assert property (@(posedge clk) chk_off || !chk_fwd ||
                   ((act_inv_mask_i & chk_fwd_oh) == {N_CCP{1'b0}}))
  else $error("ehn_snp_chk: Inv and forward to the same port in one action");

  snp_rly_take_onehot :
  assert property (@(posedge clk) chk_off ||
                   ((rly_take_i & (rly_take_i - 1'b1)) == {TRK_DEPTH{1'b0}}))
  else $error("ehn_snp_chk: relay take not one-hot");

  snp_rly_take_req :
  assert property (@(posedge clk) chk_off || ((rly_take_i & ~rly_req_i) == {TRK_DEPTH{1'b0}}))
  else $error("ehn_snp_chk: relay taken from an entry with nothing to relay");

endmodule
