// ehn_dtx_tbl: routing table of direct transfer, one entry per tracker entry.
// An entry holds the memory record (undecided, ROUTE or DROP, and a kill flag that a timeout
// sets) for the entry's memory read, the forward record (pending, with route, write-back-if-
// dirty, timed-out and clean flags, and the forward's target port) for a forward's answer, and
// the destination fields (INFO_W bits) that an action writes. The forwarded line's address
// sits in a 1R1W RAM written by actions. Forward records that a snoop timeout completes are
// picked one at a time into a registered one-hot (tp_*).
// Writes: one action per cycle; every action rewrites or empties the forward record. Clears:
// N_MEM memory and one forward clear port (registered done events) empty a record.
// Lookups: N_MEM memory ports and one forward port, each a TRK_DEPTH:1 one-hot AND-OR select
// of flops decoded from the caller's (registered) index; a line read by the forward port's
// index returns the RAM word in the next cycle. ok_o gives per entry (combinational from the
// records and the destinations' registered room flags) whether a memory line may leave
// (decided, and DROP or its destination has room by room_i).
// Latency: lookups combinational; a write or a clear is visible from the next cycle.
// Handshakes: tp_valid_o/tp_take_i. A write and a clear of one record in one cycle leave it
// written.

module ehn_dtx_tbl #(
  parameter N_CCP     = 8,    // coherent ports, 1 to 16
  parameter N_IOP     = 4,    // I/O ports, 1 to 8
  parameter TRK_DEPTH = 128,  // entries, power of 2, 8 to 128
  parameter N_MEM     = 2,    // memory clear and lookup ports, 1 to 4
  parameter INFO_W    = 18,   // destination fields of a routed record
  parameter LINE_W    = 34,   // line address
  parameter PORT_W    = 4     // forward target port
) (
  input  wire                               clk,
  input  wire                               rst_n,
  // Write from the action: either record or both, shared destination fields
  input  wire                               wr_valid_i,
  input  wire [      $clog2(TRK_DEPTH)-1:0] wr_trk_i,
  input  wire                               wr_mem_i,        // write the memory record
  input  wire                               wr_mem_route_i,  // memory data goes to the requester
  input  wire                               wr_fwd_i,        // write the forward record
  input  wire                               wr_fwd_route_i,  // forwarded data to the requester
  input  wire                               wr_fwd_wb_i,     // dirty forwarded data to memory
  input  wire                               wr_fwd_clean_i,  // target is a clean forwarder
  input  wire [                 INFO_W-1:0] wr_info_i,
  input  wire [                 LINE_W-1:0] wr_line_i,
  input  wire [                 PORT_W-1:0] wr_port_i,       // the forward's target port
  // Timeout of an entry (event): MEM kills the memory record, SNP kills a decided memory
  // record and marks a pending forward record timed out
  input  wire                               tmo_valid_i,
  input  wire                               tmo_snp_i,       // kind SNP (else MEM)
  input  wire [      $clog2(TRK_DEPTH)-1:0] tmo_trk_i,
  // A forwarded answer of an entry looked up and accepted by the lane (event)
  input  wire                               ans_valid_i,
  input  wire [      $clog2(TRK_DEPTH)-1:0] ans_trk_i,
  // A memory read issued for an entry (event): clears a kill left from an earlier timeout
  input  wire                               rdiss_valid_i,
  input  wire [      $clog2(TRK_DEPTH)-1:0] rdiss_trk_i,
  // Clears (registered done events)
  input  wire [                  N_MEM-1:0] mclr_valid_i,
  input  wire [N_MEM*$clog2(TRK_DEPTH)-1:0] mclr_trk_i,
  input  wire                               fclr_valid_i,
  input  wire [      $clog2(TRK_DEPTH)-1:0] fclr_trk_i,
  // Destinations with room for a line (registered in the destinations), and per entry
  // (combinational from registers): the memory record is decided and DROP or its
  // destination has room
  input  wire [          N_CCP+N_IOP+1-1:0] room_i,
  // Isolated coherent ports (level): a record to one of them reads as not routed
  input  wire [                  N_CCP-1:0] iso_i,
  output wire [              TRK_DEPTH-1:0] ok_o,
  // Per entry: the entry's snoop collection is not finished (registered, from the snoop
  // unit): a line for the atomic unit waits (an ATOMIC's line comes after every holder's
  // answer)
  input  wire [              TRK_DEPTH-1:0] snp_busy_i,
  // Per entry: its destination has room, or its parked line is dropped (combinational; for
  // the lane's parked lines)
  output wire [              TRK_DEPTH-1:0] room_o,
  // Destination-field lookup for the lane's park, by a one-hot entry; route is clear for a
  // parked line of the atomic unit whose entry has had a snoop timeout since its action
  input  wire [              TRK_DEPTH-1:0] prd_oh_i,
  output reg  [                 INFO_W-1:0] prd_info_o,
  output reg                                prd_route_o,
  // Memory-record lookup per memory stream, by a one-hot entry (the stream's pick register)
  input  wire [        N_MEM*TRK_DEPTH-1:0] mrd_oh_i,
  output reg  [                  N_MEM-1:0] mrd_route_o,
  output reg  [           N_MEM*INFO_W-1:0] mrd_info_o,
  // Forward-record lookup for the forwarded-data lane
  input  wire [      $clog2(TRK_DEPTH)-1:0] frd_trk_i,
  output reg                                frd_pending_o,
  output reg                                frd_route_o,
  output reg                                frd_wb_o,
  output reg                                frd_to_o,        // timed out
  output reg                                frd_clean_o,     // target is a clean forwarder
  output reg  [                 PORT_W-1:0] frd_port_o,      // the forward's target port
  // The snoop unit's per entry and port word "an answer now is the collection's" (registered
  // there), selected by frd_trk_i
  input  wire [        TRK_DEPTH*N_CCP-1:0] snp_ans_ok_i,
  output reg  [                  N_CCP-1:0] frd_ans_ok_o,
  output reg  [                 INFO_W-1:0] frd_info_o,
  // Line read at frd_trk_i; the word in the next cycle
  input  wire                               lrd_en_i,
  output wire [                 LINE_W-1:0] lrd_act_line_o,
  // Pick of a timed-out forward record still to be completed (registered)
  output wire                               tp_valid_o,
  output wire [      $clog2(TRK_DEPTH)-1:0] tp_trk_o,
  input  wire                               tp_take_i
);

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam DST_AT = N_CCP + N_IOP;  // the atomic unit's destination bit

  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_tbl: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (N_MEM < 1 || N_MEM > 4) begin : g_bad_n_mem
      $error("ehn_dtx_tbl: N_MEM must be 1 to 4");
    end
    if (N_CCP < 1 || N_CCP > 16 || N_IOP < 1 || N_IOP > 8) begin : g_bad_ports
      $error("ehn_dtx_tbl: N_CCP must be 1 to 16 and N_IOP 1 to 8");
    end
    if (INFO_W != DTX_INFO_W) begin : g_bad_info_w
      $error("ehn_dtx_tbl: INFO_W must be DTX_INFO_W");
    end
  endgenerate

  wire [       TRK_DEPTH-1:0] tbl_m_dec;
  wire [       TRK_DEPTH-1:0] tbl_m_route;
  wire [       TRK_DEPTH-1:0] tbl_f_pend;
  wire [       TRK_DEPTH-1:0] tbl_f_route;
  wire [       TRK_DEPTH-1:0] tbl_f_wb;
  wire [       TRK_DEPTH-1:0] tbl_f_to;
  wire [       TRK_DEPTH-1:0] tbl_f_clean;
  wire [TRK_DEPTH*PORT_W-1:0] tbl_f_port;
  wire [       TRK_DEPTH-1:0] tbl_tp_vec;  // timed out, not yet picked
  wire [       TRK_DEPTH-1:0] tbl_tp_first;
  wire                        tbl_tp_load;
  wire [TRK_DEPTH*INFO_W-1:0] tbl_info;
  wire [       TRK_DEPTH-1:0] tbl_pk_route;

  genvar ent;
  genvar prt;
  generate
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
      localparam [TRK_W-1:0] ENT_IDX = ent;
      wire              ent_wr;
      wire [ N_MEM-1:0] ent_mclr_by;
      wire              ent_mclr;
      wire              ent_fclr;
      wire              ent_tmo;
      wire              ent_rdiss;
      wire              ent_ans;
      wire              ent_kill_set;
      reg               ent_m_dec_q;
      reg               ent_m_dec_d;
      reg               ent_m_route_q;
      reg               ent_m_route_d;
      reg               ent_f_pend_q;
      reg               ent_f_pend_d;
      reg               ent_f_route_q;
      reg               ent_f_route_d;
      reg               ent_f_wb_q;
      reg               ent_f_wb_d;
      reg               ent_m_kill_q;
      reg               ent_m_kill_d;
      reg               ent_f_to_q;
      reg               ent_f_to_d;
      reg               ent_f_iss_q;
      reg               ent_f_iss_d;
      reg               ent_f_ans_q;
      reg               ent_f_ans_d;
      reg  [INFO_W-1:0] ent_info_q;
      reg               ent_f_clean_q;
      reg  [PORT_W-1:0] ent_f_port_q;

      assign ent_wr = wr_valid_i & (wr_trk_i == ENT_IDX);
      // Room at the record's destination: one-hot AND-OR of the destinations' room flags by
      // the stored kind and port.
      wire [DTX_KIND_W-1:0] ent_kind = ent_info_q[DTX_INFO_KIND_LSB+:DTX_KIND_W];
      wire [CCP_PORT_W-1:0] ent_port = ent_info_q[DTX_INFO_PORT_LSB+:CCP_PORT_W];
      wire [     N_CCP-1:0] ent_ccp_room;
      wire [     N_CCP-1:0] ent_ccp_iso;
      wire [     N_IOP-1:0] ent_iop_room;
      for (prt = 0; prt < N_CCP; prt = prt + 1) begin : g_ccp_room
        localparam [CCP_PORT_W-1:0] PORT_IDX = prt;
        assign ent_ccp_room[prt] = (ent_port == PORT_IDX) & room_i[prt];
        assign ent_ccp_iso[prt]  = (ent_port == PORT_IDX) & iso_i[prt];
      end
      // The destination is an isolated coherent port: its lines are dropped where they wait
      // (a stream, the lane, the park), so that the port's slot holds at most the line it has
      // already offered on the link (which completes there).
      wire ent_iso = (ent_kind == DTX_KIND_CCP) & |ent_ccp_iso;
      for (prt = 0; prt < N_IOP; prt = prt + 1) begin : g_iop_room
        localparam [CCP_PORT_W-1:0] PORT_IDX = prt;
        assign ent_iop_room[prt] = (ent_port == PORT_IDX) & room_i[N_CCP+prt];
      end
      // The atomic unit gets an ATOMIC's line only once the entry's snoop collection is
      // finished: every holder's Inv-Ack counted and, for AT3, the owner's line in the park.
      wire ent_at = (ent_kind == DTX_KIND_AT);
      wire ent_room = ((ent_kind == DTX_KIND_CCP) & |ent_ccp_room) |
                      ((ent_kind == DTX_KIND_IOP) & |ent_iop_room) |
                      (ent_at & room_i[DST_AT] & ~snp_busy_i[ent]);

      for (prt = 0; prt < N_MEM; prt = prt + 1) begin : g_mclr
        assign ent_mclr_by[prt] = mclr_valid_i[prt] & (mclr_trk_i[prt*TRK_W+:TRK_W] == ENT_IDX);
      end
      assign ent_mclr     = |ent_mclr_by;
      assign ent_fclr     = fclr_valid_i & (fclr_trk_i == ENT_IDX);
      assign ent_tmo      = tmo_valid_i & (tmo_trk_i == ENT_IDX);
      assign ent_rdiss    = rdiss_valid_i & (rdiss_trk_i == ENT_IDX);
      assign ent_ans      = ans_valid_i & (ans_trk_i == ENT_IDX);
      // A MEM timeout always has a read outstanding. A SNP timeout leaves the memory record:
      // a line from memory to the requester (an action with invalidations only) is still
      // delivered, as the tracker sends nothing in its place (doc/units/tracker.rst).
      assign ent_kill_set = ent_tmo & ~tmo_snp_i;

      // Kill: the entry's memory line is dropped whatever the record says. Cleared when that
      // read's line has left (its clear) or when a new read is issued for the entry; a
      // timeout in the same cycle wins.
      always @* begin
        ent_m_kill_d = ent_m_kill_q;
        if (ent_kill_set) begin
          ent_m_kill_d = 1'b1;
        end else if (ent_mclr | ent_rdiss) begin
          ent_m_kill_d = 1'b0;
        end
      end

      // Answered: the lane has taken the forward's answer (a later answer is a stray).
      // Timed out: a pending forward with no answer taken; its answer is now late. Issued:
      // picked for completion. All three end with the record (its clear or a new write).
      always @* begin
        ent_f_ans_d = ent_f_ans_q;
        ent_f_to_d  = ent_f_to_q;
        ent_f_iss_d = ent_f_iss_q;
        if (ent_wr | ent_fclr) begin
          ent_f_ans_d = 1'b0;
          ent_f_to_d  = 1'b0;
          ent_f_iss_d = 1'b0;
        end else begin
          if (ent_ans) begin
            ent_f_ans_d = 1'b1;
          end
          if (ent_tmo & tmo_snp_i & ent_f_pend_q & ~ent_f_ans_q & ~ent_ans) begin
            ent_f_to_d = 1'b1;
          end
          if (tbl_tp_load & tbl_tp_first[ent]) begin
            ent_f_iss_d = 1'b1;
          end
        end
      end

      always @* begin
        ent_m_dec_d   = ent_m_dec_q;
        ent_m_route_d = ent_m_route_q;
        if (ent_wr & wr_mem_i) begin
          ent_m_dec_d   = 1'b1;
          ent_m_route_d = wr_mem_route_i;
        end else if (ent_mclr) begin
          ent_m_dec_d   = 1'b0;
          ent_m_route_d = 1'b0;
        end
      end

      always @* begin
        ent_f_pend_d  = ent_f_pend_q;
        ent_f_route_d = ent_f_route_q;
        ent_f_wb_d    = ent_f_wb_q;
        if (ent_wr & wr_fwd_i) begin
          ent_f_pend_d  = 1'b1;
          ent_f_route_d = wr_fwd_route_i;
          ent_f_wb_d    = wr_fwd_wb_i;
        end else if (ent_fclr | ent_wr) begin
          // A clear, or an action without a forward: a forward record left from the entry's
          // previous allocation (its answer never came: SNP_ACK) must not catch a later line.
          ent_f_pend_d  = 1'b0;
          ent_f_route_d = 1'b0;
          ent_f_wb_d    = 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_m_dec_q   <= 1'b0;
          ent_m_route_q <= 1'b0;
          ent_f_pend_q  <= 1'b0;
          ent_f_route_q <= 1'b0;
          ent_f_wb_q    <= 1'b0;
          ent_m_kill_q  <= 1'b0;
          ent_f_to_q    <= 1'b0;
          ent_f_iss_q   <= 1'b0;
          ent_f_ans_q   <= 1'b0;
        end else begin
          ent_m_dec_q   <= ent_m_dec_d;
          ent_m_route_q <= ent_m_route_d;
          ent_f_pend_q  <= ent_f_pend_d;
          ent_f_route_q <= ent_f_route_d;
          ent_f_wb_q    <= ent_f_wb_d;
          ent_m_kill_q  <= ent_m_kill_d;
          ent_f_to_q    <= ent_f_to_d;
          ent_f_iss_q   <= ent_f_iss_d;
          ent_f_ans_q   <= ent_f_ans_d;
        end
      end

      // Destination fields: written by every action that writes a record. An entry has one
      // action per allocation, so the two records never need different fields.
      always @(posedge clk) begin
        if (ent_wr & (wr_mem_i | wr_fwd_i)) begin
          ent_info_q <= wr_info_i;
        end
      end

      // The forward's target port and whether it held the line as the MESIF forwarder (read
      // with the record: only the target's answer is the forward's).
      always @(posedge clk) begin
        if (ent_wr & wr_fwd_i) begin
          ent_f_clean_q <= wr_fwd_clean_i;
          ent_f_port_q  <= wr_port_i;
        end
      end

      // A killed record reads as decided DROP.
      assign tbl_m_dec[ent]                 = ent_m_dec_q | ent_m_kill_q;
      assign tbl_m_route[ent]               = ent_m_route_q & ~ent_m_kill_q & ~ent_iso;
      // From registers only (the records and the destinations' registered room flags): a
      // pick is checked again by the stream's lookup (a killed record is dropped) and offer
      // (a line not taken gives the offer stage back).
      assign ok_o[ent]                      = tbl_m_dec[ent] & (~tbl_m_route[ent] | ent_room);
      // A parked line was committed when it was decided: only the requester's isolation drops
      // it. An AT3 line whose entry's snoop timeout counted a silent sharer's Inv-Ack as given
      // goes to the atomic unit once the collection is finished, like an AT1 / AT2 line.
      assign room_o[ent]                    = ent_room | ent_iso;
      assign tbl_pk_route[ent]              = ~ent_iso;
      // A forward record waits for an answer while pending, not answered and not timed out.
      assign tbl_f_pend[ent]                = ent_f_pend_q & ~ent_f_ans_q & ~ent_f_to_q;
      assign tbl_f_route[ent]               = ent_f_route_q & ~ent_iso;
      assign tbl_f_wb[ent]                  = ent_f_wb_q;
      assign tbl_f_to[ent]                  = ent_f_pend_q & ent_f_to_q;
      assign tbl_f_clean[ent]               = ent_f_clean_q;
      assign tbl_f_port[ent*PORT_W+:PORT_W] = ent_f_port_q;
      assign tbl_tp_vec[ent]                = ent_f_to_q & ~ent_f_iss_q;
      assign tbl_info[ent*INFO_W+:INFO_W]   = ent_info_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Lookups: one-hot AND-OR selects; the forward port's one-hot is an equality decode of the
  // index
  // -------------------------------------------------------------------------
  integer lk;
  integer sel;

  always @* begin
    mrd_route_o = {N_MEM{1'b0}};
    mrd_info_o  = {(N_MEM * INFO_W) {1'b0}};
    for (lk = 0; lk < N_MEM; lk = lk + 1) begin
      for (sel = 0; sel < TRK_DEPTH; sel = sel + 1) begin
        if (mrd_oh_i[lk*TRK_DEPTH+sel]) begin
          mrd_route_o[lk] = mrd_route_o[lk] | tbl_m_route[sel];
          mrd_info_o[lk*INFO_W+:INFO_W] = mrd_info_o[lk*INFO_W+:INFO_W] |
                                          tbl_info[sel*INFO_W+:INFO_W];
        end
      end
    end
  end

  always @* begin
    prd_info_o  = {INFO_W{1'b0}};
    prd_route_o = 1'b0;
    for (sel = 0; sel < TRK_DEPTH; sel = sel + 1) begin
      if (prd_oh_i[sel]) begin
        prd_info_o  = prd_info_o | tbl_info[sel*INFO_W+:INFO_W];
        prd_route_o = prd_route_o | tbl_pk_route[sel];
      end
    end
  end

  always @* begin
    frd_pending_o = 1'b0;
    frd_route_o   = 1'b0;
    frd_wb_o      = 1'b0;
    frd_to_o      = 1'b0;
    frd_clean_o   = 1'b0;
    frd_port_o    = {PORT_W{1'b0}};
    frd_ans_ok_o  = {N_CCP{1'b0}};
    frd_info_o    = {INFO_W{1'b0}};
    for (sel = 0; sel < TRK_DEPTH; sel = sel + 1) begin
      if (frd_trk_i == sel[TRK_W-1:0]) begin
        frd_pending_o = frd_pending_o | tbl_f_pend[sel];
        frd_route_o   = frd_route_o | tbl_f_route[sel];
        frd_wb_o      = frd_wb_o | tbl_f_wb[sel];
        frd_to_o      = frd_to_o | tbl_f_to[sel];
        frd_clean_o   = frd_clean_o | tbl_f_clean[sel];
        frd_port_o    = frd_port_o | tbl_f_port[sel*PORT_W+:PORT_W];
        frd_ans_ok_o  = frd_ans_ok_o | snp_ans_ok_i[sel*N_CCP+:N_CCP];
        frd_info_o    = frd_info_o | tbl_info[sel*INFO_W+:INFO_W];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Timed-out forward pick: the lowest timed-out record not yet picked, its index registered.
  // A record is picked once (its issued flag is set in the cycle of the pick).
  // -------------------------------------------------------------------------
  reg  [TRK_W-1:0] tbl_tp_trk_q;
  wire [TRK_W-1:0] tbl_tp_idx;
  reg              tbl_tp_valid_q;
  reg              tbl_tp_valid_d;

  ehn_first_one #(
    .N(TRK_DEPTH)
  ) u_tp_first (
    .vec_i  (tbl_tp_vec),
    .first_o(tbl_tp_first),
    /* verilator lint_off PINCONNECTEMPTY */
    .above_o()               // only the one-hot lowest bit is needed
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ehn_onehot_enc #(
    .N(TRK_DEPTH)
  ) u_tp_enc (
    .onehot_i(tbl_tp_first),
    .idx_o   (tbl_tp_idx)
  );

  assign tbl_tp_load = ~tbl_tp_valid_q | tp_take_i;

  always @* begin
    tbl_tp_valid_d = tbl_tp_valid_q;
    if (tbl_tp_load) begin
      tbl_tp_valid_d = |tbl_tp_vec;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_tp_valid_q <= 1'b0;
    end else begin
      tbl_tp_valid_q <= tbl_tp_valid_d;
    end
  end

  always @(posedge clk) begin
    if (tbl_tp_load) begin
      tbl_tp_trk_q <= tbl_tp_idx;
    end
  end

  assign tp_valid_o = tbl_tp_valid_q;
  assign tp_trk_o   = tbl_tp_trk_q;

  // -------------------------------------------------------------------------
  // Line address RAM. The lane reads an entry only while its forward record is pending, and
  // the record's writer wrote the line at least one cycle before: never the same address in
  // one cycle.
  // -------------------------------------------------------------------------
  ehn_ram_2p #(
    .DEPTH(TRK_DEPTH),
    .WIDTH(LINE_W)
  ) u_act_line (
    .clk      (clk),
    .rd_en_i  (lrd_en_i),
    .rd_addr_i(frd_trk_i),
    .rd_data_o(lrd_act_line_o),
    .wr_en_i  (wr_valid_i & wr_fwd_i),
    .wr_addr_i(wr_trk_i),
    .wr_data_i(wr_line_i)
  );

endmodule
