// ehn_trk_pick: one-hot AND-OR select of one entry's field out of the fields of every entry.
// data_o is the field of the entry whose bit is set in oh_i, zero when oh_i is zero; oh_i must
// be one-hot or zero (a registered grant of a select stage, or a decoded event).
// Timing: one AND level and a DEPTH-input OR tree per bit (clog2(DEPTH) levels of two-input
// gates), no index decode and no shifter. Latency: combinational. Handshakes: none.

module ehn_trk_pick (
  oh_i,
  data_i,
  data_o
);

  parameter DEPTH = 16;  // entries
  parameter W = 8;  // field width

  input wire [DEPTH-1:0] oh_i;  // selected entry, one-hot or zero
  input wire [DEPTH*W-1:0] data_i;  // field of every entry, entry i at [i*W +: W]
  output reg [W-1:0] data_o;  // field of the selected entry

  integer ent_i;

  always @* begin
    data_o = {W{1'b0}};
    for (ent_i = 0; ent_i < DEPTH; ent_i = ent_i + 1) begin
      data_o = data_o | (data_i[ent_i*W+:W] & {W{oh_i[ent_i]}});
    end
  end

endmodule
