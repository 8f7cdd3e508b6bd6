// ehn_blocks_tb: Verilator bench of the small control blocks proved in blocks.sby. It drives
// ehn_rr_arb, ehn_wrr_arb, ehn_fifo and ehn_skid with random requests, weights, takes and
// valid/ready traffic (producers hold valid and data until ready, as the channel rules
// require), and ehn_ing_crd at edge-pair's size in its formal harness (ehn_ing_crd_fv.sv)
// with random ingress and client events under the harness's rules, and resets them once
// under traffic.
// The checkers of dv/assertions/common and the credit checker are bound to them
// (ehn_common_bind.sv, ehn_blocks_bind.sv, ehn_ing_bind.sv) and run as concurrent SVA; a
// failing assertion stops the simulation with an error. Seed: +verilator+seed+N; length:
// CYCLES.
// Run by make formal-blocks (Verilator --binary --assert).

module ehn_blocks_tb;
  localparam CYCLES = 40000;
  localparam W = 3;

  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  integer cyc = 0;

  always #1 clk = !clk;

  // Arbiters: random requests, takes and weights (weights change rarely, as register writes).
  reg  [4:0] rr_req;
  reg        rr_take;
  wire [4:0] rr_gnt;
  wire [2:0] rr_idx;
  reg  [2:0] wrr_req;
  reg  [5:0] wrr_weight;
  reg        wrr_take;
  wire [2:0] wrr_gnt;
  wire [1:0] wrr_idx;

  ehn_rr_arb #(
    .N(5)
  ) u_rr (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (rr_req),
    .take_i   (rr_take),
    .gnt_o    (rr_gnt),
    .gnt_idx_o(rr_idx)
  );

  ehn_wrr_arb #(
    .N       (3),
    .WEIGHT_W(2)
  ) u_wrr (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (wrr_req),
    .weight_i (wrr_weight),
    .take_i   (wrr_take),
    .gnt_o    (wrr_gnt),
    .gnt_idx_o(wrr_idx)
  );

  // Queues: a producer that holds valid and data until ready, a consumer with random ready.
  reg          fifo_in_valid;
  reg  [W-1:0] fifo_in_data;
  wire         fifo_in_ready;
  wire         fifo_out_valid;
  reg          fifo_out_ready;
  wire [W-1:0] fifo_out_data;
  wire [  1:0] fifo_count;
  reg          skid_in_valid;
  reg  [W-1:0] skid_in_data;
  wire         skid_in_ready;
  wire         skid_out_valid;
  reg          skid_out_ready;
  wire [W-1:0] skid_out_data;

  ehn_fifo #(
    .WIDTH(W),
    .DEPTH(3)
  ) u_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (fifo_in_valid),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in_data),
    .out_valid_o(fifo_out_valid),
    .out_ready_i(fifo_out_ready),
    .out_data_o (fifo_out_data),
    .count_o    (fifo_count)
  );

  ehn_skid #(
    .WIDTH(W)
  ) u_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (skid_in_valid),
    .in_ready_o (skid_in_ready),
    .in_data_i  (skid_in_data),
    .out_valid_o(skid_out_valid),
    .out_ready_i(skid_out_ready),
    .out_data_o (skid_out_data)
  );

  // Credit counters: 2 ports, 14 entries, in their formal harness (ehn_ing_crd_fv.sv), whose
  // assumptions (the ingress and client rules) and strengthening invariants run here as
  // assertions too; events are chosen at the falling edge from the module's flags and the
  // harness's client view of the cycle.
  localparam CN = 2;
  reg [CN*4-1:0] crd_weight;
  reg [  CN-1:0] crd_offer;
  reg [  CN-1:0] crd_offer_put;
  reg [  CN-1:0] crd_rty;
  reg [  CN-1:0] crd_rty_put;
  reg [  CN-1:0] crd_use;
  reg [  CN-1:0] crd_rel;
  reg [  CN-1:0] crd_put;
  reg            crd_free_v;
  reg [     4:0] crd_free_src;
  reg [  CN-1:0] crd_room2;
  integer        cp;
  integer        crd_pick;
  integer        crd_held;
  reg            crd_cls;
  // The harness's client view of port cp (f_view: {trk, wait_get, wait_put, held_get,
  // held_put}, TXN_W = 8 bits each).
  reg     [ 7:0] crd_trk;
  reg     [ 7:0] crd_held_get;
  reg     [ 7:0] crd_held_put;

  ehn_ing_crd_fv #(
    .N_CCP      (CN),
    .REQ_ENTRIES(14)
  ) u_crd_fv (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_port_weight_i(crd_weight),
    .offer_i          (crd_offer),
    .offer_put_i      (crd_offer_put),
    .rty_i            (crd_rty),
    .rty_put_i        (crd_rty_put),
    .crd_use_i        (crd_use),
    .crd_rel_i        (crd_rel),
    .crd_put_i        (crd_put),
    .trk_free_valid_i (crd_free_v),
    .trk_free_src_i   (crd_free_src),
    .irsp_room2_i     (crd_room2)
  );

  // One head per port and cycle: offered with the admission flag of its class (one port per
  // cycle), retried without it, or a credited request taken or dropped while a credit of its
  // class is held; a free event for a port with a request in the tracker. Clients keep at most
  // 64 transactions at the home.
  always @(negedge clk) begin
    crd_offer  = {CN{1'b0}};
    crd_rty    = {CN{1'b0}};
    crd_use    = {CN{1'b0}};
    crd_rel    = {CN{1'b0}};
    crd_put    = {CN{1'b0}};
    crd_free_v = 1'b0;
    for (cp = 0; cp < CN; cp = cp + 1) begin
      crd_cls  = $urandom_range(0, 3) == 0;
      crd_pick = $urandom_range(0, 5);
      {crd_trk, crd_held_get, crd_held_put} = {
        u_crd_fv.f_view[cp*40+32+:8], u_crd_fv.f_view[cp*40+8+:8], u_crd_fv.f_view[cp*40+:8]
      };
      crd_held = 32'(crd_held_get) + 32'(crd_held_put);
      if ((crd_pick <= 2) && (32'(crd_trk) + 32'(u_crd_fv.f_view[cp*40+24+:8]) +
                              32'(u_crd_fv.f_view[cp*40+16+:8]) + crd_held < 64)) begin
        if (crd_cls ? u_crd_fv.adm_put_ok[cp] : u_crd_fv.adm_get_ok[cp]) begin
          crd_offer[cp]     = (crd_offer == {CN{1'b0}});
          crd_offer_put[cp] = crd_cls;
        end else begin
          crd_rty[cp]     = 1'b1;
          crd_rty_put[cp] = crd_cls;
        end
      end else if ((crd_pick >= 3) && (crd_held != 0)) begin
        crd_put[cp] = (crd_held_get == 0) || ((crd_held_put != 0) && crd_cls);
        crd_use[cp] = crd_pick != 5;
        crd_rel[cp] = crd_pick == 5;
      end
    end
    cp = $urandom_range(0, CN - 1);
    if ((u_crd_fv.f_view[cp*40+32+:8] != 0) && ($urandom_range(0, 2) != 0)) begin
      crd_free_v   = 1'b1;
      crd_free_src = 5'(cp);
    end
    crd_room2 = ($urandom_range(0, 7) != 0) ? {CN{1'b1}} : CN'($urandom);
  end

  // Stimulus, changed after each rising edge. Reset is low for the first 3 cycles and again
  // for 2 cycles at CYCLES/2 (reset under traffic).
  always @(posedge clk) begin
    cyc      <= cyc + 1;
    rst_n    <= !((cyc < 3) || ((cyc >= CYCLES / 2) && (cyc < CYCLES / 2 + 2)));
    // Requesters mostly keep asking (long waits), sometimes drop out.
    rr_req   <= ($urandom_range(0, 3) == 0) ? 5'($urandom) : (rr_req | 5'($urandom));
    rr_take  <= $urandom_range(0, 3) != 0;
    wrr_req  <= ($urandom_range(0, 3) == 0) ? 3'($urandom) : (wrr_req | 3'($urandom));
    wrr_take <= $urandom_range(0, 3) != 0;
    if ((cyc < 3) || ($urandom_range(0, 999) == 0)) begin
      wrr_weight <= 6'($urandom);
      crd_weight <= 8'($urandom);
    end
    if (!fifo_in_valid || fifo_in_ready) begin
      fifo_in_valid <= $urandom_range(0, 2) != 0;
      fifo_in_data  <= W'($urandom);
    end
    fifo_out_ready <= $urandom_range(0, 2) != 0;
    if (!skid_in_valid || skid_in_ready) begin
      skid_in_valid <= $urandom_range(0, 2) != 0;
      skid_in_data  <= W'($urandom);
    end
    skid_out_ready <= $urandom_range(0, 2) != 0;
    if (cyc == CYCLES) begin
      $display("ehn_blocks_tb: %0d cycles done", CYCLES);
      $finish;
    end
  end

  initial begin
    rr_req         = 5'd0;
    rr_take        = 1'b0;
    wrr_req        = 3'd0;
    wrr_take       = 1'b0;
    wrr_weight     = 6'd0;
    fifo_in_valid  = 1'b0;
    fifo_in_data   = {W{1'b0}};
    fifo_out_ready = 1'b0;
    skid_in_valid  = 1'b0;
    skid_in_data   = {W{1'b0}};
    skid_out_ready = 1'b0;
    crd_weight     = 8'h11;
    crd_free_src   = 5'd0;
    crd_rty_put    = {CN{1'b0}};
    crd_offer_put  = {CN{1'b0}};
    crd_room2      = {CN{1'b1}};
  end

endmodule
