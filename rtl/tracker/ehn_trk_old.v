// ehn_trk_old: the requesting entries of the oldest requesting age class.
// Among the entries of req_i, those whose age class (ehn_trk_age, thermometer codes) is the
// highest of the requesting classes are set in elig_o; the others are cleared. A caller then
// picks one of elig_o (lowest index or round robin), so an entry is always served before every
// requesting entry at least one age class younger.
// Timing: per class bit a DEPTH-input OR of the requests of that class (clog2(DEPTH) levels),
// then per entry a CLS_W-input AND-NOR against its class. Latency: combinational.
// Handshakes: none.

module ehn_trk_old (
  req_i,
  cls_i,
  elig_o
);

  parameter DEPTH = 16;  // entries
  parameter CLS_W = 3;  // age-class thermometer bits per entry (ehn_trk_age)

  input wire [DEPTH-1:0] req_i;  // requesting entries
  input wire [DEPTH*CLS_W-1:0] cls_i;  // entry i's class at [i*CLS_W +: CLS_W]
  output wire [DEPTH-1:0] elig_o;  // requesting entries of the oldest requesting class

  reg     [CLS_W-1:0] old_cls_any;  // [k]: an entry of a class above k requests
  integer             ent_i;

  always @* begin
    old_cls_any = {CLS_W{1'b0}};
    for (ent_i = 0; ent_i < DEPTH; ent_i = ent_i + 1) begin
      old_cls_any = old_cls_any | (cls_i[ent_i*CLS_W+:CLS_W] & {CLS_W{req_i[ent_i]}});
    end
  end

  // An entry is eligible when it requests and has every class bit that some requester has
  // (the classes are thermometer codes, so that is the highest requesting class).
  genvar ent_g;
  generate
    for (ent_g = 0; ent_g < DEPTH; ent_g = ent_g + 1) begin : g_ent
      assign elig_o[ent_g] = req_i[ent_g] & ~|(old_cls_any & ~cls_i[ent_g*CLS_W+:CLS_W]);
    end
  endgenerate

endmodule
