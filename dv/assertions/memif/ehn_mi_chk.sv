// ehn_mi_chk: properties of the memory interface's read inputs and read-data streams, bound to
// every ehn_memif (ehn_memif_bind.sv). Checked: a read on input p carries a line whose port
// is p (the fold written here from the unit page's Address interleave, not the unit's cell);
// every read input is ready; an md beat's md_last is its beat 1; md valid is held until ready.
// Concurrent SVA for simulation (Verilator --assert). Checks start at the first rising clk
// that samples rst_n low.

module ehn_mi_chk #(
  parameter N_MEM  = 2,
  parameter LINE_W = 34
) (
  input wire                    clk,
  input wire                    rst_n,
  // Read inputs, one per memory port
  input wire [       N_MEM-1:0] rd_valid_i,
  input wire [       N_MEM-1:0] rd_ready_i,
  input wire [N_MEM*LINE_W-1:0] rd_line_i,
  // Read-data streams
  input wire [       N_MEM-1:0] md_valid_i,
  input wire [       N_MEM-1:0] md_ready_i,
  input wire [       N_MEM-1:0] md_beat_i,
  input wire [       N_MEM-1:0] md_last_i
);

  localparam SEL_W = (N_MEM > 1) ? $clog2(N_MEM) : 1;

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  // Port of a line: bit b is the XOR of the line bits j with j mod SEL_W = b (N_MEM > 1).
  function automatic integer chk_port;
    input [LINE_W-1:0] line;
    integer             j;
    reg     [SEL_W-1:0] acc;
    begin
      acc = {SEL_W{1'b0}};
      for (j = 0; j < LINE_W; j = j + 1) begin
        acc[j%SEL_W] = acc[j%SEL_W] ^ line[j];
      end
      chk_port = (N_MEM > 1) ? acc : 0;
    end
  endfunction

  genvar p;
  generate
    for (p = 0; p < N_MEM; p = p + 1) begin : g_port
      mi_rd_port :
      assert property (@(posedge clk) disable iff (chk_off) rd_valid_i[p] |-> (chk_port(
          rd_line_i[p*LINE_W+:LINE_W]
      ) == p))
      else $error("ehn_mi_chk: read on input %0d for a line of another port", p);

      mi_rd_ready :
      assert property (@(posedge clk) disable iff (chk_off) rd_ready_i[p])
      else $error("ehn_mi_chk: read input %0d not ready", p);

      mi_md_last :
      assert property (@(posedge clk) disable iff (chk_off)
        md_valid_i[p] |-> (md_last_i[p] == md_beat_i[p]))
      else $error("ehn_mi_chk: md_last is not beat 1 on port %0d", p);

      mi_md_held :
      assert property (@(posedge clk) disable iff (chk_off)
        md_valid_i[p] && !md_ready_i[p] |=> md_valid_i[p])
      else $error("ehn_mi_chk: md valid dropped before ready on port %0d", p);
    end
  endgenerate

endmodule
