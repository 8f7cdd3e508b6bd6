// ehn_trk_alloc: tracker allocation, address CAM and hazard resolution.
// T1 (the cycle in_valid_i & in_ready_o): the request takes the registered free-entry choice
// (lowest free index); its line is compared with every valid entry and the match vector is
// registered. Two candidates for the next choice are encoded every cycle from state that does
// not depend on the allocation: the lowest free entry and the lowest free entry other than the
// current choice; the allocation only selects between them (2:1 into the register), so
// back-to-back allocations never pick the same entry and the allocation decision drives no
// priority encoder.
// T2 (next cycle): hazard = registered matches still valid and not freeing in T2; with a
// hazard the entry that is its line's chain tail is returned (t2_tail_vec_o) to be linked and
// lk_kill_o cancels the speculative lookup. No stage does both the DEPTH x LINE_W compare and
// a DEPTH-wide reduction.
// A waiting EVICT request (inj_valid_i, a back-invalidation victim) takes T1 instead of the
// ingress's request and a victim entry (registered choice of its own); it waits while an
// ingress lookup offered in the previous cycle has not been taken (inj_sel_o low).
// Handshakes: in_ready_o = free request entry & no woken lookup waiting & no EVICT selected &
// lk_ready_i; the new lookup's valid (lk_new_valid_o) does not depend on lk_ready_i.

module ehn_trk_alloc (
  clk,
  rst_n,
  in_valid_i,
  in_ready_o,
  in_line_i,
  in_rd_i,
  inj_valid_i,
  inj_sel_o,
  lk_ready_i,
  lk_new_valid_o,
  lk_new_want_o,
  lk_kill_o,
  wake_busy_i,
  ent_valid_i,
  ent_free_i,
  ent_tail_i,
  ent_line_i,
  rep_pend_i,
  wk_busy_i,
  alloc_o,
  alloc_idx_o,
  alloc_vec_o,
  t2_valid_o,
  t2_idx_o,
  t2_line_o,
  t2_rd_o,
  t2_hazard_o,
  t2_tail_vec_o
);

  parameter DEPTH = 16;  // entries, power of 2
  parameter LINE_W = 34;  // line address width
  parameter [DEPTH-1:0] REQ_MASK = {DEPTH{1'b1}};  // entries that requests may take

  localparam IDX_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  // Admitted request (T1)
  input wire in_valid_i;  // a request is offered
  output wire in_ready_o;  // the request is taken
  input wire [LINE_W-1:0] in_line_i;  // its line address
  input wire in_rd_i;  // it reads memory
  // EVICT request of a back-invalidation victim (its fields are muxed in by the caller)
  input wire inj_valid_i;  // an EVICT request waits
  output wire inj_sel_o;  // the T1 request is the EVICT request (in_line_i, in_rd_i are its)
  // Lookup slot
  input wire lk_ready_i;  // the snoop filter takes a lookup
  output wire lk_new_valid_o;  // the new request's lookup is offered
  output wire lk_new_want_o;  // a new (or EVICT) request with an entry waits for the slot
  output wire lk_kill_o;  // T2: cancel the lookup taken in T1
  input wire wake_busy_i;  // a woken entry holds the lookup slot
  // Entry state
  input wire [DEPTH-1:0] ent_valid_i;  // valid entries
  input wire [DEPTH-1:0] ent_free_i;  // entries freeing this cycle
  input wire [DEPTH-1:0] ent_tail_i;  // entries that are their chain's tail
  input wire [DEPTH*LINE_W-1:0] ent_line_i;  // line of every entry
  input wire [DEPTH-1:0] rep_pend_i;  // freed entries whose free report is still pending
  input wire [DEPTH-1:0] wk_busy_i;  // freed chain heads whose successor is not woken yet
  // Allocation (T1)
  output wire alloc_o;  // an entry is allocated this cycle
  output wire [IDX_W-1:0] alloc_idx_o;  // the allocated entry
  output wire [DEPTH-1:0] alloc_vec_o;  // the same, one-hot (zero without alloc_o)
  // Hazard resolution (T2)
  output wire t2_valid_o;  // the entry allocated last cycle is in T2
  output wire [IDX_W-1:0] t2_idx_o;  // that entry
  output wire [LINE_W-1:0] t2_line_o;  // its line
  output wire t2_rd_o;  // it reads memory
  output wire t2_hazard_o;  // it found a valid entry of its line
  output wire [DEPTH-1:0] t2_tail_vec_o;  // the chain tail it is linked behind

  // -------------------------------------------------------------------------
  // Free-entry choice (registered)
  // -------------------------------------------------------------------------
  reg              free_avail_q;
  reg  [IDX_W-1:0] free_idx_q;
  reg              free_avail_d;
  reg  [IDX_W-1:0] free_idx_d;
  wire             free_avail_enc;
  wire [IDX_W-1:0] free_idx_enc;
  wire [DEPTH-1:0] free_next;
  wire             alloc_fire;
  wire [DEPTH-1:0] alloc_vec;

  // Victim-entry choice (registered), for EVICT requests only.
  reg              vfree_avail_q;
  reg  [IDX_W-1:0] vfree_idx_q;
  reg              vfree_avail_d;
  reg  [IDX_W-1:0] vfree_idx_d;
  wire             vfree_avail_enc;
  wire [IDX_W-1:0] vfree_idx_enc;
  wire [DEPTH-1:0] vfree_next;
  // An ingress lookup offered and not taken keeps the slot (its payload is held).
  reg              ing_hold_q;
  wire             ing_hold_d;
  wire             inj_sel;
  wire             sel_avail;
  wire [IDX_W-1:0] sel_idx;

  assign inj_sel        = inj_valid_i & ~ing_hold_q;
  assign sel_avail      = inj_sel ? vfree_avail_q : free_avail_q;
  assign sel_idx        = inj_sel ? vfree_idx_q : free_idx_q;
  assign in_ready_o     = free_avail_q & ~wake_busy_i & lk_ready_i & ~inj_sel;
  assign lk_new_want_o  = (inj_sel | in_valid_i) & sel_avail;
  assign lk_new_valid_o = lk_new_want_o & ~wake_busy_i;
  assign alloc_fire     = lk_new_valid_o & lk_ready_i;
  assign ing_hold_d     = ~inj_sel & lk_new_valid_o & ~lk_ready_i;
  assign inj_sel_o      = inj_sel;

  ehn_trk_dec #(
    .DEPTH(DEPTH)
  ) u_alloc_dec (
    .en_i (alloc_fire),
    .idx_i(sel_idx),
    .oh_o (alloc_vec)
  );

  // Request entries free next cycle: free now or freeing now, minus those whose free report
  // is still pending (their src field is read by the report). The current choice is either
  // taken now or kept, so the next choice is the lowest of these other than the current
  // choice when it is taken, and the lowest of all when it is not.
  wire [DEPTH-1:0] free_cur_vec;  // current request-entry choice, one-hot
  wire [DEPTH-1:0] vfree_cur_vec;  // current victim-entry choice, one-hot
  wire             free_avail_oth;
  wire [IDX_W-1:0] free_idx_oth;
  wire             vfree_avail_oth;
  wire [IDX_W-1:0] vfree_idx_oth;
  wire             free_taken;  // the request-entry choice is allocated now
  wire             vfree_taken;  // the victim-entry choice is allocated now

  assign free_next   = (~ent_valid_i | ent_free_i) & ~rep_pend_i & ~wk_busy_i & REQ_MASK;
  assign vfree_next  = (~ent_valid_i | ent_free_i) & ~wk_busy_i & ~REQ_MASK;
  assign free_taken  = alloc_fire & ~inj_sel;
  assign vfree_taken = alloc_fire & inj_sel;

  ehn_trk_dec #(
    .DEPTH(DEPTH)
  ) u_free_cur_dec (
    .en_i (free_avail_q),
    .idx_i(free_idx_q),
    .oh_o (free_cur_vec)
  );

  ehn_trk_dec #(
    .DEPTH(DEPTH)
  ) u_vfree_cur_dec (
    .en_i (vfree_avail_q),
    .idx_i(vfree_idx_q),
    .oh_o (vfree_cur_vec)
  );

  ehn_prio_enc #(
    .N(DEPTH)
  ) u_free_enc (
    .req_i  (free_next),
    .valid_o(free_avail_enc),
    .idx_o  (free_idx_enc)
  );

  ehn_prio_enc #(
    .N(DEPTH)
  ) u_free_oth_enc (
    .req_i  (free_next & ~free_cur_vec),
    .valid_o(free_avail_oth),
    .idx_o  (free_idx_oth)
  );

  ehn_prio_enc #(
    .N(DEPTH)
  ) u_vfree_enc (
    .req_i  (vfree_next),
    .valid_o(vfree_avail_enc),
    .idx_o  (vfree_idx_enc)
  );

  ehn_prio_enc #(
    .N(DEPTH)
  ) u_vfree_oth_enc (
    .req_i  (vfree_next & ~vfree_cur_vec),
    .valid_o(vfree_avail_oth),
    .idx_o  (vfree_idx_oth)
  );

  // The entry offered with a lookup that the snoop filter has not taken yet is held, so that
  // lk_trk_o does not change while lk_valid_o waits for lk_ready_i (it stays free: nothing
  // else allocates).
  always @* begin
    free_avail_d = free_avail_enc;
    free_idx_d   = free_idx_enc;
    if (free_taken) begin
      free_avail_d = free_avail_oth;
      free_idx_d   = free_idx_oth;
    end
    if (~inj_sel & lk_new_valid_o & ~lk_ready_i) begin
      free_avail_d = free_avail_q;
      free_idx_d   = free_idx_q;
    end
  end

  always @* begin
    vfree_avail_d = vfree_avail_enc;
    vfree_idx_d   = vfree_idx_enc;
    if (vfree_taken) begin
      vfree_avail_d = vfree_avail_oth;
      vfree_idx_d   = vfree_idx_oth;
    end
    if (inj_sel & lk_new_valid_o & ~lk_ready_i) begin
      vfree_avail_d = vfree_avail_q;
      vfree_idx_d   = vfree_idx_q;
    end
  end

  // After reset every entry is free and entry 0 is the lowest; the victim choice is made in
  // the first cycle after reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_avail_q  <= 1'b1;
      free_idx_q    <= {IDX_W{1'b0}};
      vfree_avail_q <= 1'b0;
      vfree_idx_q   <= {IDX_W{1'b0}};
      ing_hold_q    <= 1'b0;
    end else begin
      free_avail_q  <= free_avail_d;
      free_idx_q    <= free_idx_d;
      vfree_avail_q <= vfree_avail_d;
      vfree_idx_q   <= vfree_idx_d;
      ing_hold_q    <= ing_hold_d;
    end
  end

  assign alloc_o     = alloc_fire;
  assign alloc_idx_o = sel_idx;
  assign alloc_vec_o = alloc_vec;

  // -------------------------------------------------------------------------
  // CAM compare (T1), registered
  // -------------------------------------------------------------------------
  wire [DEPTH-1:0] cam_match_t1;
  reg  [DEPTH-1:0] cam_match_q;

  genvar ent_g;
  generate
    for (ent_g = 0; ent_g < DEPTH; ent_g = ent_g + 1) begin : g_cam
      assign cam_match_t1[ent_g] = ent_valid_i[ent_g] &
                                   (ent_line_i[ent_g*LINE_W +: LINE_W] == in_line_i);
    end
  endgenerate

  // Loaded every cycle; only read while t2_valid_q is set.
  always @(posedge clk) begin
    cam_match_q <= cam_match_t1;
  end

  // -------------------------------------------------------------------------
  // T2 register: the request allocated in T1
  // -------------------------------------------------------------------------
  reg              t2_valid_q;
  reg [ IDX_W-1:0] t2_idx_q;
  reg [LINE_W-1:0] t2_line_q;
  reg              t2_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= alloc_fire;
    end
  end

  always @(posedge clk) begin
    if (alloc_fire) begin
      t2_idx_q  <= sel_idx;
      t2_line_q <= in_line_i;
      t2_rd_q   <= in_rd_i;
    end
  end

  // -------------------------------------------------------------------------
  // Hazard resolution (T2)
  // -------------------------------------------------------------------------
  // A matching entry counts only while it is valid and not freeing in this cycle: an entry
  // that frees now would not see the link written now, and its successor (if any) is woken
  // now and is itself a valid match. Only a chain head can free, so a freeing match is a
  // chain of one and masking it leaves no hazard on that line.
  wire [DEPTH-1:0] hz_vec;
  wire             hz_any;

  assign hz_vec        = cam_match_q & ent_valid_i & ~ent_free_i;
  assign hz_any        = |hz_vec;
  assign t2_hazard_o   = t2_valid_q & hz_any;
  assign t2_tail_vec_o = hz_vec & ent_tail_i & {DEPTH{t2_valid_q}};
  assign lk_kill_o     = t2_hazard_o;

  assign t2_valid_o    = t2_valid_q;
  assign t2_idx_o      = t2_idx_q;
  assign t2_line_o     = t2_line_q;
  assign t2_rd_o       = t2_rd_q;

endmodule
