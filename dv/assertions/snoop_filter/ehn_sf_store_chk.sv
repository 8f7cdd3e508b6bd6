// ehn_sf_store_chk: rules of the snoop filter's one-port bank store (ehn_sf_store_bank), from
// doc/units/snoop_filter.rst, Storage and Write buffer. Per cycle out of reset:
// - each bank does at most one of: read, update write, drain write (and none besides the sweep
//   while the sweep runs);
// - at most one buffered row drains, and at most one buffered row holds any one set (so the
//   read-data select is one-hot or zero);
// - a write is buffered only when an entry is free or holds its set (no read while full).
// Checked from the first rising clk that samples rst_n low on (random initial state before).

module ehn_sf_store_chk #(
  parameter BANKS    = 8,
  parameter WB_DEPTH = 8
) (
  input wire                clk,
  input wire                rst_n,
  input wire                sweep_i,
  input wire [   BANKS-1:0] bank_rd_i,
  input wire [   BANKS-1:0] bank_wd_i,
  input wire [   BANKS-1:0] bank_dr_i,
  input wire [WB_DEPTH-1:0] drain_oh_i,
  input wire [WB_DEPTH-1:0] rd_wb_hit_i,
  input wire                wr_push_i,
  input wire [WB_DEPTH-1:0] wb_valid_i,
  input wire [WB_DEPTH-1:0] wb_match_i
);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  wire [BANKS-1:0] two_uses = (bank_rd_i & bank_wd_i) | (bank_rd_i & bank_dr_i)
                            | (bank_wd_i & bank_dr_i);

  bank_one_use :
  assert property (@(posedge clk) disable iff (chk_off) two_uses == {BANKS{1'b0}})
  else $error("ehn_sf_store_chk: a bank has two accesses in one cycle");

  sweep_alone :
  assert property (@(posedge clk) disable iff (chk_off)
    sweep_i |-> ((bank_rd_i | bank_wd_i | bank_dr_i) == {BANKS{1'b0}}))
  else $error("ehn_sf_store_chk: read or write during the reset sweep");

  drain_one :
  assert property (@(posedge clk) disable iff (chk_off)
    (drain_oh_i & (drain_oh_i - 1'b1)) == {WB_DEPTH{1'b0}})
  else $error("ehn_sf_store_chk: two buffered rows drain in one cycle");

  one_entry_per_set :
  assert property (@(posedge clk) disable iff (chk_off)
    (rd_wb_hit_i & (rd_wb_hit_i - 1'b1)) == {WB_DEPTH{1'b0}})
  else $error("ehn_sf_store_chk: two buffered rows hold the set read");

  push_has_room :
  assert property (@(posedge clk) disable iff (chk_off)
    wr_push_i |-> ((~wb_valid_i | wb_match_i) != {WB_DEPTH{1'b0}}))
  else $error("ehn_sf_store_chk: write buffered with every entry in use");

endmodule
