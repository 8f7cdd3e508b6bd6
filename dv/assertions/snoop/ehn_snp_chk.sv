// ehn_snp_chk: invariants of snoop issue (ehn_snp), bound to every instance (ehn_snp_bind.sv).
// Checked: no snoop is pushed into a queue that cannot take it (such a snoop must take the
// refused path instead); actions carry a legal forward kind, a forwarded port below N_CCP, and no Inv to the port
// they forward to; the relay take is one-hot or zero and names an entry with a relay.
// Each property is a clocked assertion of one expression, the form that Verilator checks and
// that Yosys/sby can prove. Checks start at the first rising clk that samples rst_n low
// (chk_rst_seen_q): before it, under random initial state, the registers are arbitrary.

module ehn_snp_chk #(
  parameter N_CCP     = 8,
  parameter TRK_DEPTH = 128,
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
  input wire [TRK_DEPTH-1:0] rly_req_i,
  input wire [TRK_DEPTH-1:0] rly_take_i
);

  localparam [FWD_W-1:0] FWD_NONE = 0;  // SNPK_NONE
  localparam [FWD_W-1:0] FWD_GETM = 2;  // SNPK_FWD_GETM, the largest legal kind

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

  wire             chk_fwd = act_valid_i && (act_fwd_i != FWD_NONE);
  wire [N_CCP-1:0] chk_fwd_oh = {{(N_CCP - 1) {1'b0}}, 1'b1} << act_fwd_port_i;

  snp_push_not_full :
  assert property (@(posedge clk) chk_off || ((push_i & ~push_ready_i) == {N_CCP{1'b0}}))
  else $error("ehn_snp_chk: snoop pushed into a queue that cannot take it");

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
