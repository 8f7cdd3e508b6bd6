// ehn_trk_age: age classes of the tracker entries.
// Every entry carries a saturating age class of CLS_W bits, kept as a thermometer code
// (bit k set: the class is above k; CLS_W + 1 classes, 0 the youngest). An allocation
// sets the new entry's class to 0. Every AGE_EPOCH allocations (DEPTH / (CLS_W + 1): one
// epoch of allocations per class) every entry's class goes up by one, saturating at the
// oldest class. So of two entries the one allocated at least one epoch boundary earlier has
// the higher class until both are in the oldest class; a free changes nothing. The select
// stages (ehn_trk_sel) grant the oldest class that requests first.
// A class is read only while its entry requests (after its allocation wrote it), so the
// class flops need no reset: they are datapath flops with an enable.
// The allocation is registered first (one flop per entry of the allocation one-hot and one
// for the epoch boundary), so the class updates load from registers and not from the
// tracker's allocation decision. An entry allocated in cycle t cannot request a selector
// before t+2 (its first request flag is set at the end of its T2, t+1), and its class is
// written at the end of t+1.
// Latency: an allocation in cycle t is visible in cls_o from cycle t+2.
// Handshakes: none; alloc_vec_i is a one-hot (or zero) single-cycle strobe.

module ehn_trk_age (
  clk,
  rst_n,
  alloc_vec_i,
  cls_o
);

  parameter DEPTH = 16;  // entries, power of 2, at least 8
  parameter CLS_W = 3;  // thermometer bits per entry: CLS_W + 1 classes

  localparam AGE_EPOCH = DEPTH / (CLS_W + 1);
  localparam EPOCH_W = $clog2(AGE_EPOCH);
  localparam EPOCH_LAST_I = AGE_EPOCH - 1;
  localparam [EPOCH_W-1:0] EPOCH_LAST = EPOCH_LAST_I[EPOCH_W-1:0];

  input wire clk;
  input wire rst_n;
  // Allocation (tracker T1), one-hot or zero
  input wire [DEPTH-1:0] alloc_vec_i;
  // Age class of every entry, entry i at [i*CLS_W +: CLS_W], thermometer
  output wire [DEPTH*CLS_W-1:0] cls_o;

  generate
    if (AGE_EPOCH < 2 || (1 << EPOCH_W) != AGE_EPOCH) begin : g_bad_epoch
      $error("ehn_trk_age: DEPTH / (CLS_W + 1) must be a power of 2, at least 2");
    end
  endgenerate

  reg  [  DEPTH-1:0] age_alloc_q;  // allocation of the previous cycle, one-hot or zero
  reg  [EPOCH_W-1:0] age_cnt_q;  // allocations in the current epoch
  reg  [EPOCH_W-1:0] age_cnt_d;
  reg                age_tick_q;  // the previous cycle's allocation closed an epoch
  wire               age_alloc_any;

  assign age_alloc_any = |alloc_vec_i;

  always @* begin
    age_cnt_d = age_cnt_q;
    if (age_alloc_any) begin
      age_cnt_d = age_cnt_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_alloc_q <= {DEPTH{1'b0}};
      age_cnt_q   <= {EPOCH_W{1'b0}};
      age_tick_q  <= 1'b0;
    end else begin
      age_alloc_q <= alloc_vec_i;
      age_cnt_q   <= age_cnt_d;
      age_tick_q  <= age_alloc_any & (age_cnt_q == EPOCH_LAST);
    end
  end

  // Per entry: class 0 at allocation, one class up (a 1 shifted in) at an epoch boundary. The
  // entry allocated with the boundary starts the new epoch in class 0.
  genvar ent_g;
  generate
    for (ent_g = 0; ent_g < DEPTH; ent_g = ent_g + 1) begin : g_ent
      reg  [CLS_W-1:0] cls_q;
      wire [CLS_W-1:0] cls_d;
      wire             cls_en;
      assign cls_en = age_alloc_q[ent_g] | age_tick_q;
      if (CLS_W > 1) begin : g_up
        assign cls_d = age_alloc_q[ent_g] ? {CLS_W{1'b0}} : {cls_q[CLS_W-2:0], 1'b1};
      end else begin : g_one
        assign cls_d = ~age_alloc_q[ent_g];
      end
      always @(posedge clk) begin
        if (cls_en) begin
          cls_q <= cls_d;
        end
      end
      assign cls_o[ent_g*CLS_W+:CLS_W] = cls_q;
    end
  endgenerate

endmodule
