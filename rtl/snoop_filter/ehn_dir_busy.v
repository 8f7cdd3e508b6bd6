// ehn_dir_busy: the busy forms of the directory states (doc/protocol.rst, Directory states),
// defined once for the snoop filter (a victim way marked busy) and the protocol engine (the
// state a busy way is matched as, and the busy form a request leaves on a busy way).
// busy_o: DIR_S gives DIR_BS, DIR_EM DIR_BE, DIR_O DIR_BO and DIR_F DIR_BF (one code, 7: O
// exists only outside MESIF and F only in MESIF); DIR_I and the busy states are passed
// unchanged. base_o: DIR_BS gives DIR_S, DIR_BE DIR_EM, and code 7 DIR_F when mesif_i is set
// (HN_MODE.PROTO = MESIF), else DIR_O; the other states are passed unchanged. is_busy_o:
// state_i is DIR_BS, DIR_BE or code 7. busy_o and is_busy_o do not depend on the mode.
// Depth: a 3-bit compare and a 3-bit 4:1 select. Latency: combinational. Handshakes: none.

module ehn_dir_busy (
  state_i,
  mesif_i,
  busy_o,
  base_o,
  is_busy_o
);

  `include "ehn_defs.vh"

  // State in, the directory mode, its busy form, the state it was made from, and whether it
  // is busy
  input wire [DIR_ST_W-1:0] state_i;
  input wire mesif_i;
  output reg [DIR_ST_W-1:0] busy_o;
  output reg [DIR_ST_W-1:0] base_o;
  output wire is_busy_o;

  always @* begin
    case (state_i)
      DIR_S:   busy_o = DIR_BS;
      DIR_F:   busy_o = DIR_BF;
      DIR_EM:  busy_o = DIR_BE;
      DIR_O:   busy_o = DIR_BO;
      default: busy_o = state_i;
    endcase
  end

  always @* begin
    case (state_i)
      DIR_BS:  base_o = DIR_S;
      DIR_BE:  base_o = DIR_EM;
      DIR_BO:  base_o = mesif_i ? DIR_F : DIR_O;
      default: base_o = state_i;
    endcase
  end

  assign is_busy_o = (state_i == DIR_BS) || (state_i == DIR_BE) || (state_i == DIR_BO);

endmodule
