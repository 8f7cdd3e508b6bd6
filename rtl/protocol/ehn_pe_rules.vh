// ehn_pe_rules.vh: constant rule table of the protocol engine (ehn_pe).
// GENERATED FILE: DO NOT EDIT. Written by rtl/protocol/gen_pe_rules.py
// from rtl/protocol/ehn_pe_rules.txt (the rule table of doc/protocol.rst) and the encodings
// in rtl/include/ehn_defs.vh.
// Regenerate with: python3 rtl/protocol/gen_pe_rules.py   (--check compares without writing).
// Included inside a module body after ehn_defs.vh; localparams and constant functions
// only. Abstract tuples <permission, data state, coherence> are those of SYNAPSE:
// Decoupling Protocol, Topology, and Policy for Automated Synthesis of Coherence
// Controllers, Section V-A, as listed in doc/protocol.rst.
// A module uses a part of these names: the unused-parameter lint is off inside this
// file only.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------------------------
// Key: {mode, class, state, msg, h, w, x}
// mode is HN_MODE.PROTO with the reserved value matched as MESI; state is DIR_I on a
// snoop-filter miss; H, W, X are the requester's relations to the entry.
// A row matches when ((key ^ PE_ROW_KEY[row]) & PE_ROW_MASK[row]) == 0.
// ---------------------------------------------------------------------------------------------
localparam PE_KEY_W = 13;
localparam PE_K_MODE_LSB = 11;
localparam PE_K_MODE_W = 2;
localparam PE_K_CLASS_LSB = 10;
localparam PE_K_CLASS_W = 1;
localparam PE_K_STATE_LSB = 7;
localparam PE_K_STATE_W = 3;
localparam PE_K_MSG_LSB = 3;
localparam PE_K_MSG_W = 4;
localparam PE_K_H_LSB = 2;
localparam PE_K_H_W = 1;
localparam PE_K_W_LSB = 1;
localparam PE_K_W_W = 1;
localparam PE_K_X_LSB = 0;
localparam PE_K_X_W = 1;

// ---------------------------------------------------------------------------------------------
// Action word, fields from the least significant bit:
//   ERR      the row is illegal (act_err); nothing else applies
//   NS_KEEP  the next state is the current state; else NS
//   OWN      next owner: PE_OWN_KEEP, PE_OWN_REQ (the requester), PE_OWN_NONE
//   SH       next sharers: keep, +r, -r, =r (only r), clr
//   UPD      on a hit the way is written (the row changes state, owner or sharers)
//   ALLOC    the next state is not DIR_I: on a miss a way is allocated
//   DSRC     data source (DSRC_*), FWD forward to the owner (SNPK_*)
//   INV      Inv to: none, holders other than r, holders other than r and the forwarded
//            owner, all holders
//   RSP      what the requester receives (RSPK_*), GRANT the state granted (GRANT_*)
//   ACK      the requester is given the number of Inv sent (DATA or GRANT, not ATOMIC)
//   WR       write the request's data to memory; DROP release it unwritten (PutM, PutO)
//   WB       write forwarded data to memory when dirty; CMP the requester sends COMP_ACK
// ---------------------------------------------------------------------------------------------
localparam PE_ACT_W = 29;
localparam PE_A_ERR_LSB = 0;
localparam PE_A_ERR_W = 1;
localparam PE_A_NS_KEEP_LSB = 1;
localparam PE_A_NS_KEEP_W = 1;
localparam PE_A_NS_LSB = 2;
localparam PE_A_NS_W = 3;
localparam PE_A_OWN_LSB = 5;
localparam PE_A_OWN_W = 2;
localparam PE_A_SH_LSB = 7;
localparam PE_A_SH_W = 3;
localparam PE_A_UPD_LSB = 10;
localparam PE_A_UPD_W = 1;
localparam PE_A_ALLOC_LSB = 11;
localparam PE_A_ALLOC_W = 1;
localparam PE_A_DSRC_LSB = 12;
localparam PE_A_DSRC_W = 2;
localparam PE_A_FWD_LSB = 14;
localparam PE_A_FWD_W = 2;
localparam PE_A_INV_LSB = 16;
localparam PE_A_INV_W = 2;
localparam PE_A_RSP_LSB = 18;
localparam PE_A_RSP_W = 3;
localparam PE_A_GRANT_LSB = 21;
localparam PE_A_GRANT_W = 3;
localparam PE_A_ACK_LSB = 24;
localparam PE_A_ACK_W = 1;
localparam PE_A_WR_LSB = 25;
localparam PE_A_WR_W = 1;
localparam PE_A_DROP_LSB = 26;
localparam PE_A_DROP_W = 1;
localparam PE_A_WB_LSB = 27;
localparam PE_A_WB_W = 1;
localparam PE_A_CMP_LSB = 28;
localparam PE_A_CMP_W = 1;
localparam [1:0] PE_OWN_KEEP = 2'd0;
localparam [1:0] PE_OWN_REQ = 2'd1;
localparam [1:0] PE_OWN_NONE = 2'd2;
localparam [2:0] PE_SH_KEEP = 3'd0;
localparam [2:0] PE_SH_ADD = 3'd1;
localparam [2:0] PE_SH_DEL = 3'd2;
localparam [2:0] PE_SH_ONLY = 3'd3;
localparam [2:0] PE_SH_CLR = 3'd4;
localparam [1:0] PE_INV_NONE = 2'd0;
localparam [1:0] PE_INV_OTHERS = 2'd1;
localparam [1:0] PE_INV_OTHERS_FWD = 2'd2;
localparam [1:0] PE_INV_ALL = 2'd3;

// ---------------------------------------------------------------------------------------------
// Abstract tuples {op, data, coh} (ABS_W bits)
// ---------------------------------------------------------------------------------------------
// Directory states
// DIR_I <None, NP, co>
localparam [ABS_W-1:0] PE_ABS_DIR_I = {ABS_OP_NONE, ABS_DATA_NP, ABS_CO};
// DIR_S <Rd, clean, co>
localparam [ABS_W-1:0] PE_ABS_DIR_S = {ABS_OP_RD, ABS_DATA_CLEAN, ABS_CO};
// DIR_EM <RdWr, dirty, co>
localparam [ABS_W-1:0] PE_ABS_DIR_EM = {ABS_OP_RDWR, ABS_DATA_DIRTY, ABS_CO};
// DIR_O <Rd, dirty, co>
localparam [ABS_W-1:0] PE_ABS_DIR_O = {ABS_OP_RD, ABS_DATA_DIRTY, ABS_CO};
// DIR_F <Rd, clean, co>
localparam [ABS_W-1:0] PE_ABS_DIR_F = {ABS_OP_RD, ABS_DATA_CLEAN, ABS_CO};
// DIR_BS <Rd, clean, co>
localparam [ABS_W-1:0] PE_ABS_DIR_BS = {ABS_OP_RD, ABS_DATA_CLEAN, ABS_CO};
// DIR_BE <RdWr, dirty, co>
localparam [ABS_W-1:0] PE_ABS_DIR_BE = {ABS_OP_RDWR, ABS_DATA_DIRTY, ABS_CO};
// DIR_BO <Rd, dirty, co>
localparam [ABS_W-1:0] PE_ABS_DIR_BO = {ABS_OP_RD, ABS_DATA_DIRTY, ABS_CO};
// DIR_BF <Rd, clean, co>
localparam [ABS_W-1:0] PE_ABS_DIR_BF = {ABS_OP_RD, ABS_DATA_CLEAN, ABS_CO};
// Request messages
// REQ_GETS <Rd, NP, co>
localparam [ABS_W-1:0] PE_ABS_MSG_GETS = {ABS_OP_RD, ABS_DATA_NP, ABS_CO};
// REQ_GETM <RdWr, NP, co>
localparam [ABS_W-1:0] PE_ABS_MSG_GETM = {ABS_OP_RDWR, ABS_DATA_NP, ABS_CO};
// REQ_PUTS <Rd, NP, co>
localparam [ABS_W-1:0] PE_ABS_MSG_PUTS = {ABS_OP_RD, ABS_DATA_NP, ABS_CO};
// REQ_PUTE <RdWr, clean, co>
localparam [ABS_W-1:0] PE_ABS_MSG_PUTE = {ABS_OP_RDWR, ABS_DATA_CLEAN, ABS_CO};
// REQ_PUTM <Wr, dirty, co>
localparam [ABS_W-1:0] PE_ABS_MSG_PUTM = {ABS_OP_WR, ABS_DATA_DIRTY, ABS_CO};
// REQ_PUTO <Rd, dirty, co>
localparam [ABS_W-1:0] PE_ABS_MSG_PUTO = {ABS_OP_RD, ABS_DATA_DIRTY, ABS_CO};
// REQ_GETV <Rd, NP, nco>
localparam [ABS_W-1:0] PE_ABS_MSG_GETV = {ABS_OP_RD, ABS_DATA_NP, ABS_NCO};
// REQ_PUTV <Wr, dirty, co>
localparam [ABS_W-1:0] PE_ABS_MSG_PUTV = {ABS_OP_WR, ABS_DATA_DIRTY, ABS_CO};
// REQ_ATOMIC <RdWr, NP, nco>
localparam [ABS_W-1:0] PE_ABS_MSG_ATOMIC = {ABS_OP_RDWR, ABS_DATA_NP, ABS_NCO};
// REQ_EVICT <None, NP, co>
localparam [ABS_W-1:0] PE_ABS_MSG_EVICT = {ABS_OP_NONE, ABS_DATA_NP, ABS_CO};
// REQ_RMV_I <None, NP, co>
localparam [ABS_W-1:0] PE_ABS_MSG_RMVI = {ABS_OP_NONE, ABS_DATA_NP, ABS_CO};
// REQ_RMV_S <Rd, clean, co>
localparam [ABS_W-1:0] PE_ABS_MSG_RMVS = {ABS_OP_RD, ABS_DATA_CLEAN, ABS_CO};
// Snoops and their answers
// SNP_FWD_GETS <Rd, NP, co>
localparam [ABS_W-1:0] PE_ABS_SNP_FWDGETS = {ABS_OP_RD, ABS_DATA_NP, ABS_CO};
// SNP_FWD_GETM <RdWr, NP, co>
localparam [ABS_W-1:0] PE_ABS_SNP_FWDGETM = {ABS_OP_RDWR, ABS_DATA_NP, ABS_CO};
// SNP_INV <None, NP, co>
localparam [ABS_W-1:0] PE_ABS_SNP_INV = {ABS_OP_NONE, ABS_DATA_NP, ABS_CO};
// RSPC_INV_ACK <None, NP, co>
localparam [ABS_W-1:0] PE_ABS_SNP_INVACK = {ABS_OP_NONE, ABS_DATA_NP, ABS_CO};
// DATC_SNP_CLEAN <None, clean, co>
localparam [ABS_W-1:0] PE_ABS_SNP_SNPCLEAN = {ABS_OP_NONE, ABS_DATA_CLEAN, ABS_CO};
// DATC_SNP_DIRTY <None, dirty, co>
localparam [ABS_W-1:0] PE_ABS_SNP_SNPDIRTY = {ABS_OP_NONE, ABS_DATA_DIRTY, ABS_CO};
// Client states
// client I <None, NP, co>
localparam [ABS_W-1:0] PE_ABS_CLI_I = {ABS_OP_NONE, ABS_DATA_NP, ABS_CO};
// client S <Rd, clean, co>
localparam [ABS_W-1:0] PE_ABS_CLI_S = {ABS_OP_RD, ABS_DATA_CLEAN, ABS_CO};
// client E <RdWr, clean, co>
localparam [ABS_W-1:0] PE_ABS_CLI_E = {ABS_OP_RDWR, ABS_DATA_CLEAN, ABS_CO};
// client M <RdWr, dirty, co>
localparam [ABS_W-1:0] PE_ABS_CLI_M = {ABS_OP_RDWR, ABS_DATA_DIRTY, ABS_CO};
// client O <Rd, dirty, co>
localparam [ABS_W-1:0] PE_ABS_CLI_O = {ABS_OP_RD, ABS_DATA_DIRTY, ABS_CO};
// client F <Rd, clean, co>
localparam [ABS_W-1:0] PE_ABS_CLI_F = {ABS_OP_RD, ABS_DATA_CLEAN, ABS_CO};
// client V <RdWr, dirty, nco>
localparam [ABS_W-1:0] PE_ABS_CLI_V = {ABS_OP_RDWR, ABS_DATA_DIRTY, ABS_NCO};
// client I_RC <None, NP, nco>
localparam [ABS_W-1:0] PE_ABS_CLI_I_RC = {ABS_OP_NONE, ABS_DATA_NP, ABS_NCO};

// Tuple of a directory state (illegal encodings give <None, NP, nco>).
function [ABS_W-1:0] pe_dir_abs;
  input [DIR_ST_W-1:0] st;
  begin
    case (st)
      DIR_I:   pe_dir_abs = PE_ABS_DIR_I;
      DIR_S:   pe_dir_abs = PE_ABS_DIR_S;
      DIR_EM:  pe_dir_abs = PE_ABS_DIR_EM;
      DIR_O:   pe_dir_abs = PE_ABS_DIR_O;
      DIR_F:   pe_dir_abs = PE_ABS_DIR_F;
      DIR_BS:  pe_dir_abs = PE_ABS_DIR_BS;
      DIR_BE:  pe_dir_abs = PE_ABS_DIR_BE;
      DIR_BO:  pe_dir_abs = PE_ABS_DIR_BO;
      default: pe_dir_abs = {ABS_OP_NONE, ABS_DATA_NP, ABS_NCO};
    endcase
  end
endfunction

// Tuple of a request message (illegal opcodes give <None, NP, nco>).
function [ABS_W-1:0] pe_msg_abs;
  input [CCP_REQ_OPC_W-1:0] opc;
  begin
    case (opc)
      REQ_GETS:   pe_msg_abs = PE_ABS_MSG_GETS;
      REQ_GETM:   pe_msg_abs = PE_ABS_MSG_GETM;
      REQ_PUTS:   pe_msg_abs = PE_ABS_MSG_PUTS;
      REQ_PUTE:   pe_msg_abs = PE_ABS_MSG_PUTE;
      REQ_PUTM:   pe_msg_abs = PE_ABS_MSG_PUTM;
      REQ_PUTO:   pe_msg_abs = PE_ABS_MSG_PUTO;
      REQ_GETV:   pe_msg_abs = PE_ABS_MSG_GETV;
      REQ_PUTV:   pe_msg_abs = PE_ABS_MSG_PUTV;
      REQ_ATOMIC: pe_msg_abs = PE_ABS_MSG_ATOMIC;
      REQ_EVICT:  pe_msg_abs = PE_ABS_MSG_EVICT;
      REQ_RMV_I:  pe_msg_abs = PE_ABS_MSG_RMVI;
      REQ_RMV_S:  pe_msg_abs = PE_ABS_MSG_RMVS;
      default:    pe_msg_abs = {ABS_OP_NONE, ABS_DATA_NP, ABS_NCO};
    endcase
  end
endfunction

// ---------------------------------------------------------------------------------------------
// Source rows (doc/protocol.rst names), in match order
// ---------------------------------------------------------------------------------------------
localparam PE_RULES = 75;
localparam PE_RULE_IDX_W = 7;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_CK_CLASS = 0;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_CK_OPC = 1;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI1 = 2;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI2 = 3;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI3 = 4;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI4 = 5;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI5 = 6;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI6 = 7;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI7 = 8;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI8 = 9;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI9 = 10;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RI10 = 11;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RS1 = 12;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_RS2 = 13;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_EV1 = 14;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_EV2 = 15;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_EV3 = 16;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_EV5 = 17;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_EV4 = 18;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_BSY = 19;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS1 = 20;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS2 = 21;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS3 = 22;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS4 = 23;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS5 = 24;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS6 = 25;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS7 = 26;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS8 = 27;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS9 = 28;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS10 = 29;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS11 = 30;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS12 = 31;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GS13 = 32;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GM1 = 33;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GM2 = 34;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GM3 = 35;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GM4 = 36;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GM5 = 37;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GM6 = 38;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GM7 = 39;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PS1 = 40;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PS2 = 41;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PS3 = 42;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PS4 = 43;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PS5 = 44;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PS6 = 45;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PE1 = 46;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PE2 = 47;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PE3 = 48;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PM1 = 49;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PM2 = 50;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PM3 = 51;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PO1 = 52;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PO2 = 53;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PI1 = 54;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PI2 = 55;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PI3 = 56;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PI4 = 57;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_ST1 = 58;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_ST2 = 59;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_ST3 = 60;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PI5 = 61;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GV1 = 62;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GV2 = 63;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GV3 = 64;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GV4 = 65;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_GV5 = 66;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PV1 = 67;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PV2 = 68;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PV3 = 69;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_PV4 = 70;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_AT1 = 71;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_AT2 = 72;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_AT3 = 73;
localparam [PE_RULE_IDX_W-1:0] PE_RULE_AT4 = 74;

// ---------------------------------------------------------------------------------------------
// Table rows. Key fields: mode_class_state_msg_h_w_x. Action fields from the most
// significant: CMP_WB_DROP_WR_ACK_GRANT_RSP_INV_FWD_DSRC_ALLOC_UPD_SH_OWN_NS_NS_KEEP_ERR.
// ---------------------------------------------------------------------------------------------
localparam PE_ROWS = 92;

// [0] CK_CLASS: mode MESI,MOESI,MESIF; class RC; message GetS <Rd, NP, co>, GetM <RdWr, NP, co>,
//   PutM <Wr, dirty, co>, PutO <Rd, dirty, co>; state any; H- W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R000_KEY = 13'b00_1_000_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R000_MASK = 13'b00_1_000_1010_0_0_0;
localparam [PE_ACT_W-1:0] PE_R000_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R000_RULE = PE_RULE_CK_CLASS;
// [1] CK_CLASS: mode MESI,MOESI,MESIF; class RC; message GetS <Rd, NP, co>, GetM <RdWr, NP, co>,
//   PutS <Rd, NP, co>, PutE <RdWr, clean, co>; state any; H- W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R001_KEY = 13'b00_1_000_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R001_MASK = 13'b00_1_000_1100_0_0_0;
localparam [PE_ACT_W-1:0] PE_R001_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R001_RULE = PE_RULE_CK_CLASS;
// [2] CK_OPC: mode MESI,MOESI,MESIF; class MESI,RC; message 9 (illegal), 11 (illegal); state any;
//   H- W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R002_KEY = 13'b00_0_000_1001_0_0_0;
localparam [PE_KEY_W-1:0] PE_R002_MASK = 13'b00_0_000_1101_0_0_0;
localparam [PE_ACT_W-1:0] PE_R002_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R002_RULE = PE_RULE_CK_OPC;
// [3] CK_OPC: mode MESI,MOESI,MESIF; class MESI,RC; message 10 (illegal), 11 (illegal); state any;
//   H- W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R003_KEY = 13'b00_0_000_1010_0_0_0;
localparam [PE_KEY_W-1:0] PE_R003_MASK = 13'b00_0_000_1110_0_0_0;
localparam [PE_ACT_W-1:0] PE_R003_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R003_RULE = PE_RULE_CK_OPC;
// [4] CK_OPC: mode MESI,MOESI,MESIF; class MESI,RC; message 12 (illegal); state any; H- W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R004_KEY = 13'b00_0_000_1100_0_0_0;
localparam [PE_KEY_W-1:0] PE_R004_MASK = 13'b00_0_000_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R004_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R004_RULE = PE_RULE_CK_OPC;
// [5] RI1: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state S <Rd, clean,
//   co>; H1 W- X1.
//   -> S, -r; none
localparam [PE_KEY_W-1:0] PE_R005_KEY = 13'b00_0_001_1110_1_0_1;
localparam [PE_KEY_W-1:0] PE_R005_MASK = 13'b00_0_111_1111_1_0_1;
localparam [PE_ACT_W-1:0] PE_R005_ACT = 29'b0_0_0_0_0_000_000_00_00_00_1_1_010_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R005_RULE = PE_RULE_RI1;
// [6] RI2: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state S <Rd, clean,
//   co>; H1 W- X0.
//   -> I; none
localparam [PE_KEY_W-1:0] PE_R006_KEY = 13'b00_0_001_1110_1_0_0;
localparam [PE_KEY_W-1:0] PE_R006_MASK = 13'b00_0_111_1111_1_0_1;
localparam [PE_ACT_W-1:0] PE_R006_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R006_RULE = PE_RULE_RI2;
// [7] RI3: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state F <Rd, clean,
//   co>; H1 W0 X-.
//   -> F, -r; none
localparam [PE_KEY_W-1:0] PE_R007_KEY = 13'b00_0_100_1110_1_0_0;
localparam [PE_KEY_W-1:0] PE_R007_MASK = 13'b00_0_111_1111_1_1_0;
localparam [PE_ACT_W-1:0] PE_R007_ACT = 29'b0_0_0_0_0_000_000_00_00_00_1_1_010_00_100_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R007_RULE = PE_RULE_RI3;
// [8] RI4: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state F <Rd, clean,
//   co>; H- W1 X1.
//   -> S, owner none, -r; none
localparam [PE_KEY_W-1:0] PE_R008_KEY = 13'b00_0_100_1110_0_1_1;
localparam [PE_KEY_W-1:0] PE_R008_MASK = 13'b00_0_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R008_ACT = 29'b0_0_0_0_0_000_000_00_00_00_1_1_010_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R008_RULE = PE_RULE_RI4;
// [9] RI5: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state F <Rd, clean,
//   co>; H- W1 X0.
//   -> I; none
localparam [PE_KEY_W-1:0] PE_R009_KEY = 13'b00_0_100_1110_0_1_0;
localparam [PE_KEY_W-1:0] PE_R009_MASK = 13'b00_0_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R009_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R009_RULE = PE_RULE_RI5;
// [10] RI6: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state EM <RdWr,
//   dirty, co>; H- W1 X-.
//   -> I; none
localparam [PE_KEY_W-1:0] PE_R010_KEY = 13'b00_0_010_1110_0_1_0;
localparam [PE_KEY_W-1:0] PE_R010_MASK = 13'b00_0_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R010_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R010_RULE = PE_RULE_RI6;
// [11] RI7: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state O <Rd, dirty,
//   co>; H1 W0 X-.
//   -> O, -r; none
localparam [PE_KEY_W-1:0] PE_R011_KEY = 13'b00_0_011_1110_1_0_0;
localparam [PE_KEY_W-1:0] PE_R011_MASK = 13'b00_0_111_1111_1_1_0;
localparam [PE_ACT_W-1:0] PE_R011_ACT = 29'b0_0_0_0_0_000_000_00_00_00_1_1_010_00_011_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R011_RULE = PE_RULE_RI7;
// [12] RI8: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state O <Rd, dirty,
//   co>; H- W1 X1.
//   -> S, owner none, -r; none
localparam [PE_KEY_W-1:0] PE_R012_KEY = 13'b00_0_011_1110_0_1_1;
localparam [PE_KEY_W-1:0] PE_R012_MASK = 13'b00_0_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R012_ACT = 29'b0_0_0_0_0_000_000_00_00_00_1_1_010_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R012_RULE = PE_RULE_RI8;
// [13] RI9: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state O <Rd, dirty,
//   co>; H- W1 X0.
//   -> I; none
localparam [PE_KEY_W-1:0] PE_R013_KEY = 13'b00_0_011_1110_0_1_0;
localparam [PE_KEY_W-1:0] PE_R013_MASK = 13'b00_0_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R013_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R013_RULE = PE_RULE_RI9;
// [14] RI10: mode MESI,MOESI,MESIF; class MESI,RC; message RmvI <None, NP, co>; state any; H- W-
//   X-.
//   -> keep; none
localparam [PE_KEY_W-1:0] PE_R014_KEY = 13'b00_0_000_1110_0_0_0;
localparam [PE_KEY_W-1:0] PE_R014_MASK = 13'b00_0_000_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R014_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R014_RULE = PE_RULE_RI10;
// [15] RS1: mode MESI,MOESI,MESIF; class MESI,RC; message RmvS <Rd, clean, co>; state EM <RdWr,
//   dirty, co>; H- W1 X-.
//   -> S, =r; none
localparam [PE_KEY_W-1:0] PE_R015_KEY = 13'b00_0_010_1101_0_1_0;
localparam [PE_KEY_W-1:0] PE_R015_MASK = 13'b00_0_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R015_ACT = 29'b0_0_0_0_0_000_000_00_00_00_1_1_011_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R015_RULE = PE_RULE_RS1;
// [16] RS2: mode MESI,MOESI,MESIF; class MESI,RC; message RmvS <Rd, clean, co>; state any; H- W-
//   X-.
//   -> keep; none
localparam [PE_KEY_W-1:0] PE_R016_KEY = 13'b00_0_000_1101_0_0_0;
localparam [PE_KEY_W-1:0] PE_R016_MASK = 13'b00_0_000_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R016_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R016_RULE = PE_RULE_RS2;
// [17] EV1: mode MESI,MOESI,MESIF; class MESI,RC; message EVICT <None, NP, co>; state BS <Rd,
//   clean, co>; H- W- X-.
//   -> I; Inv others and r; none
localparam [PE_KEY_W-1:0] PE_R017_KEY = 13'b00_0_101_1111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R017_MASK = 13'b00_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R017_ACT = 29'b0_0_0_0_0_000_000_11_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R017_RULE = PE_RULE_EV1;
// [18] EV2: mode MESI,MOESI,MESIF; class MESI,RC; message EVICT <None, NP, co>; state BE <RdWr,
//   dirty, co>; H- W- X-.
//   -> I; FGM; Inv others; none; wb
localparam [PE_KEY_W-1:0] PE_R018_KEY = 13'b00_0_110_1111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R018_MASK = 13'b00_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R018_ACT = 29'b0_1_0_0_0_000_000_10_10_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R018_RULE = PE_RULE_EV2;
// [19] EV3: mode MESI,MOESI; class MESI,RC; message EVICT <None, NP, co>; state BO/BF <Rd, dirty,
//   co>; H- W- X-.
//   -> I; FGM; Inv others; none; wb
localparam [PE_KEY_W-1:0] PE_R019_KEY = 13'b00_0_111_1111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R019_MASK = 13'b10_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R019_ACT = 29'b0_1_0_0_0_000_000_10_10_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R019_RULE = PE_RULE_EV3;
// [20] EV5: mode MESIF; class MESI,RC; message EVICT <None, NP, co>; state BO/BF <Rd, dirty, co>;
//   H- W- X-.
//   -> I; Inv others and r; none
localparam [PE_KEY_W-1:0] PE_R020_KEY = 13'b10_0_111_1111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R020_MASK = 13'b10_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R020_ACT = 29'b0_0_0_0_0_000_000_11_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R020_RULE = PE_RULE_EV5;
// [21] EV4: mode MESI,MOESI,MESIF; class MESI,RC; message EVICT <None, NP, co>; state I <None, NP,
//   co>, F <Rd, clean, co>; H- W- X-.
//   -> keep; none
localparam [PE_KEY_W-1:0] PE_R021_KEY = 13'b00_0_000_1111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R021_MASK = 13'b00_0_011_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R021_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R021_RULE = PE_RULE_EV4;
// [22] EV4: mode MESI,MOESI,MESIF; class MESI,RC; message EVICT <None, NP, co>; state I <None, NP,
//   co>, S <Rd, clean, co>, EM <RdWr, dirty, co>, O <Rd, dirty, co>; H- W- X-.
//   -> keep; none
localparam [PE_KEY_W-1:0] PE_R022_KEY = 13'b00_0_000_1111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R022_MASK = 13'b00_0_100_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R022_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R022_RULE = PE_RULE_EV4;
// [23] BSY: mode MESI,MOESI,MESIF; class MESI,RC; message any; state BS <Rd, clean, co>, BO/BF
//   <Rd, dirty, co>; H- W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R023_KEY = 13'b00_0_101_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R023_MASK = 13'b00_0_101_0000_0_0_0;
localparam [PE_ACT_W-1:0] PE_R023_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R023_RULE = PE_RULE_BSY;
// [24] BSY: mode MESI,MOESI,MESIF; class MESI,RC; message any; state BE <RdWr, dirty, co>, BO/BF
//   <Rd, dirty, co>; H- W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R024_KEY = 13'b00_0_110_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R024_MASK = 13'b00_0_110_0000_0_0_0;
localparam [PE_ACT_W-1:0] PE_R024_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R024_RULE = PE_RULE_BSY;
// [25] GS1: mode MESI,MOESI,MESIF; class MESI; message GetS <Rd, NP, co>; state I <None, NP, co>;
//   H- W- X-.
//   -> EM, owner r, =r; mem; DATA E; cmp
localparam [PE_KEY_W-1:0] PE_R025_KEY = 13'b00_0_000_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R025_MASK = 13'b00_1_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R025_ACT = 29'b1_0_0_0_1_001_001_00_00_01_1_1_011_01_010_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R025_RULE = PE_RULE_GS1;
// [26] GS2: mode MESIF; class MESI; message GetS <Rd, NP, co>; state S <Rd, clean, co>; H0 W- X-.
//   -> F, owner r, +r; mem; DATA F; cmp
localparam [PE_KEY_W-1:0] PE_R026_KEY = 13'b10_0_001_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R026_MASK = 13'b10_1_111_1111_1_0_0;
localparam [PE_ACT_W-1:0] PE_R026_ACT = 29'b1_0_0_0_1_011_001_00_00_01_1_1_001_01_100_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R026_RULE = PE_RULE_GS2;
// [27] GS3: mode MESI,MOESI; class MESI; message GetS <Rd, NP, co>; state S <Rd, clean, co>; H0 W-
//   X-.
//   -> S, +r; mem; DATA S; cmp
localparam [PE_KEY_W-1:0] PE_R027_KEY = 13'b00_0_001_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R027_MASK = 13'b10_1_111_1111_1_0_0;
localparam [PE_ACT_W-1:0] PE_R027_ACT = 29'b1_0_0_0_1_000_001_00_00_01_1_1_001_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R027_RULE = PE_RULE_GS3;
// [28] GS4: mode MESI,MOESI,MESIF; class MESI; message GetS <Rd, NP, co>; state S <Rd, clean, co>;
//   H1 W- X-.
//   -> keep; mem; DATA S; cmp
localparam [PE_KEY_W-1:0] PE_R028_KEY = 13'b00_0_001_0000_1_0_0;
localparam [PE_KEY_W-1:0] PE_R028_MASK = 13'b00_1_111_1111_1_0_0;
localparam [PE_ACT_W-1:0] PE_R028_ACT = 29'b1_0_0_0_1_000_001_00_00_01_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R028_RULE = PE_RULE_GS4;
// [29] GS5: mode MESI,MOESI,MESIF; class MESI; message GetS <Rd, NP, co>; state EM <RdWr, dirty,
//   co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R029_KEY = 13'b00_0_010_0000_0_1_0;
localparam [PE_KEY_W-1:0] PE_R029_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R029_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R029_RULE = PE_RULE_GS5;
// [30] GS6: mode MESI; class MESI; message GetS <Rd, NP, co>; state EM <RdWr, dirty, co>; H- W0
//   X-.
//   -> S, owner none, +r; FGS; owner; DATA S; wb; cmp
localparam [PE_KEY_W-1:0] PE_R030_KEY = 13'b00_0_010_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R030_MASK = 13'b11_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R030_ACT = 29'b1_1_0_0_1_000_001_00_01_10_1_1_001_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R030_RULE = PE_RULE_GS6;
// [31] GS7: mode MOESI; class MESI; message GetS <Rd, NP, co>; state EM <RdWr, dirty, co>; H- W0
//   X-.
//   -> O, owner keep, +r; FGS; owner; DATA S; cmp
localparam [PE_KEY_W-1:0] PE_R031_KEY = 13'b01_0_010_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R031_MASK = 13'b01_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R031_ACT = 29'b1_0_0_0_1_000_001_00_01_10_1_1_001_00_011_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R031_RULE = PE_RULE_GS7;
// [32] GS8: mode MESIF; class MESI; message GetS <Rd, NP, co>; state EM <RdWr, dirty, co>; H- W0
//   X-.
//   -> F, owner r, +r; FGS; owner; DATA F; wb; cmp
localparam [PE_KEY_W-1:0] PE_R032_KEY = 13'b10_0_010_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R032_MASK = 13'b10_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R032_ACT = 29'b1_1_0_0_1_011_001_00_01_10_1_1_001_01_100_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R032_RULE = PE_RULE_GS8;
// [33] GS9: mode MESI,MOESI,MESIF; class MESI; message GetS <Rd, NP, co>; state O <Rd, dirty, co>;
//   H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R033_KEY = 13'b00_0_011_0000_0_1_0;
localparam [PE_KEY_W-1:0] PE_R033_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R033_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R033_RULE = PE_RULE_GS9;
// [34] GS10: mode MESI,MOESI,MESIF; class MESI; message GetS <Rd, NP, co>; state O <Rd, dirty,
//   co>; H- W0 X-.
//   -> O, keep, +r; FGS; owner; DATA S; cmp
localparam [PE_KEY_W-1:0] PE_R034_KEY = 13'b00_0_011_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R034_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R034_ACT = 29'b1_0_0_0_1_000_001_00_01_10_1_1_001_00_011_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R034_RULE = PE_RULE_GS10;
// [35] GS11: mode MESI,MOESI,MESIF; class MESI; message GetS <Rd, NP, co>; state F <Rd, clean,
//   co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R035_KEY = 13'b00_0_100_0000_0_1_0;
localparam [PE_KEY_W-1:0] PE_R035_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R035_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R035_RULE = PE_RULE_GS11;
// [36] GS12: mode MESI,MOESI,MESIF; class MESI; message GetS <Rd, NP, co>; state F <Rd, clean,
//   co>; H1 W0 X-.
//   -> keep; mem; DATA S; cmp
localparam [PE_KEY_W-1:0] PE_R036_KEY = 13'b00_0_100_0000_1_0_0;
localparam [PE_KEY_W-1:0] PE_R036_MASK = 13'b00_1_111_1111_1_1_0;
localparam [PE_ACT_W-1:0] PE_R036_ACT = 29'b1_0_0_0_1_000_001_00_00_01_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R036_RULE = PE_RULE_GS12;
// [37] GS13: mode MESI,MOESI,MESIF; class MESI; message GetS <Rd, NP, co>; state F <Rd, clean,
//   co>; H0 W0 X-.
//   -> F, owner r, +r; FGS; owner; DATA F; cmp
localparam [PE_KEY_W-1:0] PE_R037_KEY = 13'b00_0_100_0000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R037_MASK = 13'b00_1_111_1111_1_1_0;
localparam [PE_ACT_W-1:0] PE_R037_ACT = 29'b1_0_0_0_1_011_001_00_01_10_1_1_001_01_100_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R037_RULE = PE_RULE_GS13;
// [38] GM1: mode MESI,MOESI,MESIF; class MESI; message GetM <RdWr, NP, co>; state I <None, NP,
//   co>; H- W- X-.
//   -> EM, owner r, =r; mem; DATA M; cmp
localparam [PE_KEY_W-1:0] PE_R038_KEY = 13'b00_0_000_0001_0_0_0;
localparam [PE_KEY_W-1:0] PE_R038_MASK = 13'b00_1_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R038_ACT = 29'b1_0_0_0_1_010_001_00_00_01_1_1_011_01_010_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R038_RULE = PE_RULE_GM1;
// [39] GM2: mode MESI,MOESI,MESIF; class MESI; message GetM <RdWr, NP, co>; state S <Rd, clean,
//   co>; H- W- X-.
//   -> EM, owner r, =r; Inv others; mem; DATA M; cmp
localparam [PE_KEY_W-1:0] PE_R039_KEY = 13'b00_0_001_0001_0_0_0;
localparam [PE_KEY_W-1:0] PE_R039_MASK = 13'b00_1_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R039_ACT = 29'b1_0_0_0_1_010_001_01_00_01_1_1_011_01_010_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R039_RULE = PE_RULE_GM2;
// [40] GM3: mode MESI,MOESI,MESIF; class MESI; message GetM <RdWr, NP, co>; state F <Rd, clean,
//   co>; H- W- X-.
//   -> EM, owner r, =r; Inv others; mem; DATA M; cmp
localparam [PE_KEY_W-1:0] PE_R040_KEY = 13'b00_0_100_0001_0_0_0;
localparam [PE_KEY_W-1:0] PE_R040_MASK = 13'b00_1_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R040_ACT = 29'b1_0_0_0_1_010_001_01_00_01_1_1_011_01_010_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R040_RULE = PE_RULE_GM3;
// [41] GM4: mode MESI,MOESI,MESIF; class MESI; message GetM <RdWr, NP, co>; state EM <RdWr, dirty,
//   co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R041_KEY = 13'b00_0_010_0001_0_1_0;
localparam [PE_KEY_W-1:0] PE_R041_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R041_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R041_RULE = PE_RULE_GM4;
// [42] GM5: mode MESI,MOESI,MESIF; class MESI; message GetM <RdWr, NP, co>; state EM <RdWr, dirty,
//   co>; H- W0 X-.
//   -> EM, owner r, =r; FGM; owner; DATA M; cmp
localparam [PE_KEY_W-1:0] PE_R042_KEY = 13'b00_0_010_0001_0_0_0;
localparam [PE_KEY_W-1:0] PE_R042_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R042_ACT = 29'b1_0_0_0_1_010_001_00_10_10_1_1_011_01_010_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R042_RULE = PE_RULE_GM5;
// [43] GM6: mode MESI,MOESI,MESIF; class MESI; message GetM <RdWr, NP, co>; state O <Rd, dirty,
//   co>; H- W1 X-.
//   -> EM, owner r, =r; Inv others; none; GRANT M; cmp
localparam [PE_KEY_W-1:0] PE_R043_KEY = 13'b00_0_011_0001_0_1_0;
localparam [PE_KEY_W-1:0] PE_R043_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R043_ACT = 29'b1_0_0_0_1_010_010_01_00_00_1_1_011_01_010_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R043_RULE = PE_RULE_GM6;
// [44] GM7: mode MESI,MOESI,MESIF; class MESI; message GetM <RdWr, NP, co>; state O <Rd, dirty,
//   co>; H- W0 X-.
//   -> EM, owner r, =r; FGM; Inv others; owner; DATA M; cmp
localparam [PE_KEY_W-1:0] PE_R044_KEY = 13'b00_0_011_0001_0_0_0;
localparam [PE_KEY_W-1:0] PE_R044_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R044_ACT = 29'b1_0_0_0_1_010_001_10_10_10_1_1_011_01_010_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R044_RULE = PE_RULE_GM7;
// [45] PS1: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>; state S <Rd, clean, co>;
//   H1 W- X1.
//   -> S, -r; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R045_KEY = 13'b00_0_001_0010_1_0_1;
localparam [PE_KEY_W-1:0] PE_R045_MASK = 13'b00_1_111_1111_1_0_1;
localparam [PE_ACT_W-1:0] PE_R045_ACT = 29'b0_0_0_0_0_000_011_00_00_00_1_1_010_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R045_RULE = PE_RULE_PS1;
// [46] PS2: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>; state S <Rd, clean, co>;
//   H1 W- X0.
//   -> I; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R046_KEY = 13'b00_0_001_0010_1_0_0;
localparam [PE_KEY_W-1:0] PE_R046_MASK = 13'b00_1_111_1111_1_0_1;
localparam [PE_ACT_W-1:0] PE_R046_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R046_RULE = PE_RULE_PS2;
// [47] PS3: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>; state F <Rd, clean, co>;
//   H1 W0 X-.
//   -> F, -r; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R047_KEY = 13'b00_0_100_0010_1_0_0;
localparam [PE_KEY_W-1:0] PE_R047_MASK = 13'b00_1_111_1111_1_1_0;
localparam [PE_ACT_W-1:0] PE_R047_ACT = 29'b0_0_0_0_0_000_011_00_00_00_1_1_010_00_100_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R047_RULE = PE_RULE_PS3;
// [48] PS4: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>; state F <Rd, clean, co>;
//   H1 W1 X1.
//   -> S, owner none, -r; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R048_KEY = 13'b00_0_100_0010_1_1_1;
localparam [PE_KEY_W-1:0] PE_R048_MASK = 13'b00_1_111_1111_1_1_1;
localparam [PE_ACT_W-1:0] PE_R048_ACT = 29'b0_0_0_0_0_000_011_00_00_00_1_1_010_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R048_RULE = PE_RULE_PS4;
// [49] PS5: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>; state F <Rd, clean, co>;
//   H1 W1 X0.
//   -> I; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R049_KEY = 13'b00_0_100_0010_1_1_0;
localparam [PE_KEY_W-1:0] PE_R049_MASK = 13'b00_1_111_1111_1_1_1;
localparam [PE_ACT_W-1:0] PE_R049_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R049_RULE = PE_RULE_PS5;
// [50] PS6: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>; state O <Rd, dirty, co>;
//   H1 W0 X-.
//   -> O, -r; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R050_KEY = 13'b00_0_011_0010_1_0_0;
localparam [PE_KEY_W-1:0] PE_R050_MASK = 13'b00_1_111_1111_1_1_0;
localparam [PE_ACT_W-1:0] PE_R050_ACT = 29'b0_0_0_0_0_000_011_00_00_00_1_1_010_00_011_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R050_RULE = PE_RULE_PS6;
// [51] PE1: mode MESI,MOESI,MESIF; class MESI; message PutE <RdWr, clean, co>; state EM <RdWr,
//   dirty, co>; H- W1 X-.
//   -> I; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R051_KEY = 13'b00_0_010_0011_0_1_0;
localparam [PE_KEY_W-1:0] PE_R051_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R051_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R051_RULE = PE_RULE_PE1;
// [52] PE2: mode MESI,MOESI,MESIF; class MESI; message PutE <RdWr, clean, co>; state O <Rd, dirty,
//   co>; H- W1 X1.
//   -> S, owner none, -r; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R052_KEY = 13'b00_0_011_0011_0_1_1;
localparam [PE_KEY_W-1:0] PE_R052_MASK = 13'b00_1_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R052_ACT = 29'b0_0_0_0_0_000_011_00_00_00_1_1_010_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R052_RULE = PE_RULE_PE2;
// [53] PE3: mode MESI,MOESI,MESIF; class MESI; message PutE <RdWr, clean, co>; state O <Rd, dirty,
//   co>; H- W1 X0.
//   -> I; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R053_KEY = 13'b00_0_011_0011_0_1_0;
localparam [PE_KEY_W-1:0] PE_R053_MASK = 13'b00_1_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R053_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R053_RULE = PE_RULE_PE3;
// [54] PM1: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>; state EM <RdWr,
//   dirty, co>; H- W1 X-.
//   -> I; wr; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R054_KEY = 13'b00_0_010_0100_0_1_0;
localparam [PE_KEY_W-1:0] PE_R054_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R054_ACT = 29'b0_0_0_1_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R054_RULE = PE_RULE_PM1;
// [55] PM2: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>; state O <Rd, dirty,
//   co>; H- W1 X1.
//   -> S, owner none, -r; wr; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R055_KEY = 13'b00_0_011_0100_0_1_1;
localparam [PE_KEY_W-1:0] PE_R055_MASK = 13'b00_1_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R055_ACT = 29'b0_0_0_1_0_000_011_00_00_00_1_1_010_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R055_RULE = PE_RULE_PM2;
// [56] PM3: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>; state O <Rd, dirty,
//   co>; H- W1 X0.
//   -> I; wr; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R056_KEY = 13'b00_0_011_0100_0_1_0;
localparam [PE_KEY_W-1:0] PE_R056_MASK = 13'b00_1_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R056_ACT = 29'b0_0_0_1_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R056_RULE = PE_RULE_PM3;
// [57] PO1: mode MOESI; class MESI; message PutO <Rd, dirty, co>; state O <Rd, dirty, co>; H- W1
//   X1.
//   -> S, owner none, -r; wr; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R057_KEY = 13'b01_0_011_0101_0_1_1;
localparam [PE_KEY_W-1:0] PE_R057_MASK = 13'b01_1_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R057_ACT = 29'b0_0_0_1_0_000_011_00_00_00_1_1_010_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R057_RULE = PE_RULE_PO1;
// [58] PO2: mode MOESI; class MESI; message PutO <Rd, dirty, co>; state O <Rd, dirty, co>; H- W1
//   X0.
//   -> I; wr; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R058_KEY = 13'b01_0_011_0101_0_1_0;
localparam [PE_KEY_W-1:0] PE_R058_MASK = 13'b01_1_111_1111_0_1_1;
localparam [PE_ACT_W-1:0] PE_R058_ACT = 29'b0_0_0_1_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R058_RULE = PE_RULE_PO2;
// [59] PI1: mode MESI,MESIF; class MESI; message PutO <Rd, dirty, co>; state any; H- W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R059_KEY = 13'b00_0_000_0101_0_0_0;
localparam [PE_KEY_W-1:0] PE_R059_MASK = 13'b01_1_000_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R059_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R059_RULE = PE_RULE_PI1;
// [60] PI2: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>; state EM <RdWr, dirty,
//   co>, O <Rd, dirty, co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R060_KEY = 13'b00_0_010_0010_0_1_0;
localparam [PE_KEY_W-1:0] PE_R060_MASK = 13'b00_1_110_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R060_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R060_RULE = PE_RULE_PI2;
// [61] PI3: mode MESI,MOESI,MESIF; class MESI; message PutE <RdWr, clean, co>; state F <Rd, clean,
//   co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R061_KEY = 13'b00_0_100_0011_0_1_0;
localparam [PE_KEY_W-1:0] PE_R061_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R061_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R061_RULE = PE_RULE_PI3;
// [62] PI3: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>, PutO <Rd, dirty, co>;
//   state F <Rd, clean, co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R062_KEY = 13'b00_0_100_0100_0_1_0;
localparam [PE_KEY_W-1:0] PE_R062_MASK = 13'b00_1_111_1110_0_1_0;
localparam [PE_ACT_W-1:0] PE_R062_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R062_RULE = PE_RULE_PI3;
// [63] PI4: mode MESI,MOESI,MESIF; class MESI; message PutO <Rd, dirty, co>; state EM <RdWr,
//   dirty, co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R063_KEY = 13'b00_0_010_0101_0_1_0;
localparam [PE_KEY_W-1:0] PE_R063_MASK = 13'b00_1_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R063_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R063_RULE = PE_RULE_PI4;
// [64] ST1: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>, PutE <RdWr, clean, co>;
//   state S <Rd, clean, co>, O <Rd, dirty, co>; H1 W0 X1.
//   -> keep, -r; drop; PUT_ACK (drop not applied: no data)
localparam [PE_KEY_W-1:0] PE_R064_KEY = 13'b00_0_001_0010_1_0_1;
localparam [PE_KEY_W-1:0] PE_R064_MASK = 13'b00_1_101_1110_1_1_1;
localparam [PE_ACT_W-1:0] PE_R064_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_1_010_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R064_RULE = PE_RULE_ST1;
// [65] ST1: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>, PutE <RdWr, clean, co>;
//   state F <Rd, clean, co>; H1 W0 X1.
//   -> keep, -r; drop; PUT_ACK (drop not applied: no data)
localparam [PE_KEY_W-1:0] PE_R065_KEY = 13'b00_0_100_0010_1_0_1;
localparam [PE_KEY_W-1:0] PE_R065_MASK = 13'b00_1_111_1110_1_1_1;
localparam [PE_ACT_W-1:0] PE_R065_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_1_010_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R065_RULE = PE_RULE_ST1;
// [66] ST1: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>, PutO <Rd, dirty, co>;
//   state S <Rd, clean, co>, O <Rd, dirty, co>; H1 W0 X1.
//   -> keep, -r; drop; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R066_KEY = 13'b00_0_001_0100_1_0_1;
localparam [PE_KEY_W-1:0] PE_R066_MASK = 13'b00_1_101_1110_1_1_1;
localparam [PE_ACT_W-1:0] PE_R066_ACT = 29'b0_0_1_0_0_000_011_00_00_00_0_1_010_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R066_RULE = PE_RULE_ST1;
// [67] ST1: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>, PutO <Rd, dirty, co>;
//   state F <Rd, clean, co>; H1 W0 X1.
//   -> keep, -r; drop; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R067_KEY = 13'b00_0_100_0100_1_0_1;
localparam [PE_KEY_W-1:0] PE_R067_MASK = 13'b00_1_111_1110_1_1_1;
localparam [PE_ACT_W-1:0] PE_R067_ACT = 29'b0_0_1_0_0_000_011_00_00_00_0_1_010_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R067_RULE = PE_RULE_ST1;
// [68] ST2: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>, PutE <RdWr, clean, co>;
//   state S <Rd, clean, co>, O <Rd, dirty, co>; H1 W0 X0.
//   -> I; drop; PUT_ACK (drop not applied: no data)
localparam [PE_KEY_W-1:0] PE_R068_KEY = 13'b00_0_001_0010_1_0_0;
localparam [PE_KEY_W-1:0] PE_R068_MASK = 13'b00_1_101_1110_1_1_1;
localparam [PE_ACT_W-1:0] PE_R068_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R068_RULE = PE_RULE_ST2;
// [69] ST2: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>, PutE <RdWr, clean, co>;
//   state F <Rd, clean, co>; H1 W0 X0.
//   -> I; drop; PUT_ACK (drop not applied: no data)
localparam [PE_KEY_W-1:0] PE_R069_KEY = 13'b00_0_100_0010_1_0_0;
localparam [PE_KEY_W-1:0] PE_R069_MASK = 13'b00_1_111_1110_1_1_1;
localparam [PE_ACT_W-1:0] PE_R069_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R069_RULE = PE_RULE_ST2;
// [70] ST2: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>, PutO <Rd, dirty, co>;
//   state S <Rd, clean, co>, O <Rd, dirty, co>; H1 W0 X0.
//   -> I; drop; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R070_KEY = 13'b00_0_001_0100_1_0_0;
localparam [PE_KEY_W-1:0] PE_R070_MASK = 13'b00_1_101_1110_1_1_1;
localparam [PE_ACT_W-1:0] PE_R070_ACT = 29'b0_0_1_0_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R070_RULE = PE_RULE_ST2;
// [71] ST2: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>, PutO <Rd, dirty, co>;
//   state F <Rd, clean, co>; H1 W0 X0.
//   -> I; drop; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R071_KEY = 13'b00_0_100_0100_1_0_0;
localparam [PE_KEY_W-1:0] PE_R071_MASK = 13'b00_1_111_1110_1_1_1;
localparam [PE_ACT_W-1:0] PE_R071_ACT = 29'b0_0_1_0_0_000_011_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R071_RULE = PE_RULE_ST2;
// [72] ST3: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>, PutE <RdWr, clean, co>;
//   state any; H0 W- X-.
//   -> keep; drop; PUT_ACK (drop not applied: no data)
localparam [PE_KEY_W-1:0] PE_R072_KEY = 13'b00_0_000_0010_0_0_0;
localparam [PE_KEY_W-1:0] PE_R072_MASK = 13'b00_1_000_1110_1_0_0;
localparam [PE_ACT_W-1:0] PE_R072_ACT = 29'b0_0_0_0_0_000_011_00_00_00_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R072_RULE = PE_RULE_ST3;
// [73] ST3: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>, PutO <Rd, dirty, co>;
//   state any; H0 W- X-.
//   -> keep; drop; PUT_ACK
localparam [PE_KEY_W-1:0] PE_R073_KEY = 13'b00_0_000_0100_0_0_0;
localparam [PE_KEY_W-1:0] PE_R073_MASK = 13'b00_1_000_1110_1_0_0;
localparam [PE_ACT_W-1:0] PE_R073_ACT = 29'b0_0_1_0_0_000_011_00_00_00_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R073_RULE = PE_RULE_ST3;
// [74] PI5: mode MESI,MOESI,MESIF; class MESI; message PutS <Rd, NP, co>, PutE <RdWr, clean, co>;
//   state any; H1 W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R074_KEY = 13'b00_0_000_0010_1_0_0;
localparam [PE_KEY_W-1:0] PE_R074_MASK = 13'b00_1_000_1110_1_0_0;
localparam [PE_ACT_W-1:0] PE_R074_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R074_RULE = PE_RULE_PI5;
// [75] PI5: mode MESI,MOESI,MESIF; class MESI; message PutM <Wr, dirty, co>, PutO <Rd, dirty, co>;
//   state any; H1 W- X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R075_KEY = 13'b00_0_000_0100_1_0_0;
localparam [PE_KEY_W-1:0] PE_R075_MASK = 13'b00_1_000_1110_1_0_0;
localparam [PE_ACT_W-1:0] PE_R075_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R075_RULE = PE_RULE_PI5;
// [76] GV1: mode MESI,MOESI,MESIF; class MESI,RC; message GetV <Rd, NP, nco>; state I <None, NP,
//   co>, F <Rd, clean, co>; H- W- X-.
//   -> keep; mem; DATA V; cmp
localparam [PE_KEY_W-1:0] PE_R076_KEY = 13'b00_0_000_0110_0_0_0;
localparam [PE_KEY_W-1:0] PE_R076_MASK = 13'b00_0_011_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R076_ACT = 29'b1_0_0_0_1_100_001_00_00_01_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R076_RULE = PE_RULE_GV1;
// [77] GV1: mode MESI,MOESI,MESIF; class MESI,RC; message GetV <Rd, NP, nco>; state I <None, NP,
//   co>, S <Rd, clean, co>; H- W- X-.
//   -> keep; mem; DATA V; cmp
localparam [PE_KEY_W-1:0] PE_R077_KEY = 13'b00_0_000_0110_0_0_0;
localparam [PE_KEY_W-1:0] PE_R077_MASK = 13'b00_0_110_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R077_ACT = 29'b1_0_0_0_1_100_001_00_00_01_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R077_RULE = PE_RULE_GV1;
// [78] GV2: mode MOESI; class MESI,RC; message GetV <Rd, NP, nco>; state EM <RdWr, dirty, co>; H-
//   W0 X-.
//   -> O, owner keep, keep; FGS; owner; DATA V; cmp
localparam [PE_KEY_W-1:0] PE_R078_KEY = 13'b01_0_010_0110_0_0_0;
localparam [PE_KEY_W-1:0] PE_R078_MASK = 13'b01_0_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R078_ACT = 29'b1_0_0_0_1_100_001_00_01_10_1_1_000_00_011_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R078_RULE = PE_RULE_GV2;
// [79] GV3: mode MESI,MESIF; class MESI,RC; message GetV <Rd, NP, nco>; state EM <RdWr, dirty,
//   co>; H- W0 X-.
//   -> S, owner none, keep; FGS; owner; DATA V; wb; cmp
localparam [PE_KEY_W-1:0] PE_R079_KEY = 13'b00_0_010_0110_0_0_0;
localparam [PE_KEY_W-1:0] PE_R079_MASK = 13'b01_0_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R079_ACT = 29'b1_1_0_0_1_100_001_00_01_10_1_1_000_10_001_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R079_RULE = PE_RULE_GV3;
// [80] GV4: mode MESI,MOESI,MESIF; class MESI,RC; message GetV <Rd, NP, nco>; state O <Rd, dirty,
//   co>; H- W0 X-.
//   -> keep; FGS; owner; DATA V; cmp
localparam [PE_KEY_W-1:0] PE_R080_KEY = 13'b00_0_011_0110_0_0_0;
localparam [PE_KEY_W-1:0] PE_R080_MASK = 13'b00_0_111_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R080_ACT = 29'b1_0_0_0_1_100_001_00_01_10_0_0_000_00_000_1_0;
localparam [PE_RULE_IDX_W-1:0] PE_R080_RULE = PE_RULE_GV4;
// [81] GV5: mode MESI,MOESI,MESIF; class MESI,RC; message GetV <Rd, NP, nco>; state EM <RdWr,
//   dirty, co>, O <Rd, dirty, co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R081_KEY = 13'b00_0_010_0110_0_1_0;
localparam [PE_KEY_W-1:0] PE_R081_MASK = 13'b00_0_110_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R081_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R081_RULE = PE_RULE_GV5;
// [82] PV1: mode MESI,MOESI,MESIF; class MESI,RC; message PutV <Wr, dirty, co>; state I <None, NP,
//   co>; H- W- X-.
//   -> I; wr; COMP
localparam [PE_KEY_W-1:0] PE_R082_KEY = 13'b00_0_000_0111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R082_MASK = 13'b00_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R082_ACT = 29'b0_0_0_1_0_000_100_00_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R082_RULE = PE_RULE_PV1;
// [83] PV2: mode MESI,MOESI,MESIF; class MESI,RC; message PutV <Wr, dirty, co>; state S <Rd,
//   clean, co>; H- W- X-.
//   -> I, owner none, clr; Inv others and r; wr; COMP
localparam [PE_KEY_W-1:0] PE_R083_KEY = 13'b00_0_001_0111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R083_MASK = 13'b00_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R083_ACT = 29'b0_0_0_1_0_000_100_11_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R083_RULE = PE_RULE_PV2;
// [84] PV2: mode MESI,MOESI,MESIF; class MESI,RC; message PutV <Wr, dirty, co>; state F <Rd,
//   clean, co>; H- W- X-.
//   -> I, owner none, clr; Inv others and r; wr; COMP
localparam [PE_KEY_W-1:0] PE_R084_KEY = 13'b00_0_100_0111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R084_MASK = 13'b00_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R084_ACT = 29'b0_0_0_1_0_000_100_11_00_00_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R084_RULE = PE_RULE_PV2;
// [85] PV3: mode MESI,MOESI,MESIF; class MESI,RC; message PutV <Wr, dirty, co>; state EM <RdWr,
//   dirty, co>, O <Rd, dirty, co>; H- W0 X-.
//   -> I, owner none, clr; FGM; Inv others and r; owner; wr; COMP
localparam [PE_KEY_W-1:0] PE_R085_KEY = 13'b00_0_010_0111_0_0_0;
localparam [PE_KEY_W-1:0] PE_R085_MASK = 13'b00_0_110_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R085_ACT = 29'b0_0_0_1_0_000_100_11_10_10_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R085_RULE = PE_RULE_PV3;
// [86] PV4: mode MESI,MOESI,MESIF; class MESI,RC; message PutV <Wr, dirty, co>; state EM <RdWr,
//   dirty, co>, O <Rd, dirty, co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R086_KEY = 13'b00_0_010_0111_0_1_0;
localparam [PE_KEY_W-1:0] PE_R086_MASK = 13'b00_0_110_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R086_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R086_RULE = PE_RULE_PV4;
// [87] AT1: mode MESI,MOESI,MESIF; class MESI,RC; message ATOMIC <RdWr, NP, nco>; state I <None,
//   NP, co>; H- W- X-.
//   -> I; mem; DATA none; cmp
localparam [PE_KEY_W-1:0] PE_R087_KEY = 13'b00_0_000_1000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R087_MASK = 13'b00_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R087_ACT = 29'b1_0_0_0_0_101_001_00_00_01_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R087_RULE = PE_RULE_AT1;
// [88] AT2: mode MESI,MOESI,MESIF; class MESI,RC; message ATOMIC <RdWr, NP, nco>; state S <Rd,
//   clean, co>; H- W- X-.
//   -> I, owner none, clr; Inv others and r; mem; DATA none; cmp
localparam [PE_KEY_W-1:0] PE_R088_KEY = 13'b00_0_001_1000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R088_MASK = 13'b00_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R088_ACT = 29'b1_0_0_0_0_101_001_11_00_01_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R088_RULE = PE_RULE_AT2;
// [89] AT2: mode MESI,MOESI,MESIF; class MESI,RC; message ATOMIC <RdWr, NP, nco>; state F <Rd,
//   clean, co>; H- W- X-.
//   -> I, owner none, clr; Inv others and r; mem; DATA none; cmp
localparam [PE_KEY_W-1:0] PE_R089_KEY = 13'b00_0_100_1000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R089_MASK = 13'b00_0_111_1111_0_0_0;
localparam [PE_ACT_W-1:0] PE_R089_ACT = 29'b1_0_0_0_0_101_001_11_00_01_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R089_RULE = PE_RULE_AT2;
// [90] AT3: mode MESI,MOESI,MESIF; class MESI,RC; message ATOMIC <RdWr, NP, nco>; state EM <RdWr,
//   dirty, co>, O <Rd, dirty, co>; H- W0 X-.
//   -> I, owner none, clr; FGM; Inv others and r; owner; DATA none; cmp
localparam [PE_KEY_W-1:0] PE_R090_KEY = 13'b00_0_010_1000_0_0_0;
localparam [PE_KEY_W-1:0] PE_R090_MASK = 13'b00_0_110_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R090_ACT = 29'b1_0_0_0_0_101_001_11_10_10_0_1_100_10_000_0_0;
localparam [PE_RULE_IDX_W-1:0] PE_R090_RULE = PE_RULE_AT3;
// [91] AT4: mode MESI,MOESI,MESIF; class MESI,RC; message ATOMIC <RdWr, NP, nco>; state EM <RdWr,
//   dirty, co>, O <Rd, dirty, co>; H- W1 X-.
//   -> illegal
localparam [PE_KEY_W-1:0] PE_R091_KEY = 13'b00_0_010_1000_0_1_0;
localparam [PE_KEY_W-1:0] PE_R091_MASK = 13'b00_0_110_1111_0_1_0;
localparam [PE_ACT_W-1:0] PE_R091_ACT = 29'b0_0_0_0_0_000_000_00_00_00_0_0_000_00_000_1_1;
localparam [PE_RULE_IDX_W-1:0] PE_R091_RULE = PE_RULE_AT4;

// Flattened tables: row r at [r*W +: W].
localparam [PE_ROWS*PE_KEY_W-1:0] PE_ROW_KEY = {
  PE_R091_KEY,
  PE_R090_KEY,
  PE_R089_KEY,
  PE_R088_KEY,
  PE_R087_KEY,
  PE_R086_KEY,
  PE_R085_KEY,
  PE_R084_KEY,
  PE_R083_KEY,
  PE_R082_KEY,
  PE_R081_KEY,
  PE_R080_KEY,
  PE_R079_KEY,
  PE_R078_KEY,
  PE_R077_KEY,
  PE_R076_KEY,
  PE_R075_KEY,
  PE_R074_KEY,
  PE_R073_KEY,
  PE_R072_KEY,
  PE_R071_KEY,
  PE_R070_KEY,
  PE_R069_KEY,
  PE_R068_KEY,
  PE_R067_KEY,
  PE_R066_KEY,
  PE_R065_KEY,
  PE_R064_KEY,
  PE_R063_KEY,
  PE_R062_KEY,
  PE_R061_KEY,
  PE_R060_KEY,
  PE_R059_KEY,
  PE_R058_KEY,
  PE_R057_KEY,
  PE_R056_KEY,
  PE_R055_KEY,
  PE_R054_KEY,
  PE_R053_KEY,
  PE_R052_KEY,
  PE_R051_KEY,
  PE_R050_KEY,
  PE_R049_KEY,
  PE_R048_KEY,
  PE_R047_KEY,
  PE_R046_KEY,
  PE_R045_KEY,
  PE_R044_KEY,
  PE_R043_KEY,
  PE_R042_KEY,
  PE_R041_KEY,
  PE_R040_KEY,
  PE_R039_KEY,
  PE_R038_KEY,
  PE_R037_KEY,
  PE_R036_KEY,
  PE_R035_KEY,
  PE_R034_KEY,
  PE_R033_KEY,
  PE_R032_KEY,
  PE_R031_KEY,
  PE_R030_KEY,
  PE_R029_KEY,
  PE_R028_KEY,
  PE_R027_KEY,
  PE_R026_KEY,
  PE_R025_KEY,
  PE_R024_KEY,
  PE_R023_KEY,
  PE_R022_KEY,
  PE_R021_KEY,
  PE_R020_KEY,
  PE_R019_KEY,
  PE_R018_KEY,
  PE_R017_KEY,
  PE_R016_KEY,
  PE_R015_KEY,
  PE_R014_KEY,
  PE_R013_KEY,
  PE_R012_KEY,
  PE_R011_KEY,
  PE_R010_KEY,
  PE_R009_KEY,
  PE_R008_KEY,
  PE_R007_KEY,
  PE_R006_KEY,
  PE_R005_KEY,
  PE_R004_KEY,
  PE_R003_KEY,
  PE_R002_KEY,
  PE_R001_KEY,
  PE_R000_KEY
};
localparam [PE_ROWS*PE_KEY_W-1:0] PE_ROW_MASK = {
  PE_R091_MASK,
  PE_R090_MASK,
  PE_R089_MASK,
  PE_R088_MASK,
  PE_R087_MASK,
  PE_R086_MASK,
  PE_R085_MASK,
  PE_R084_MASK,
  PE_R083_MASK,
  PE_R082_MASK,
  PE_R081_MASK,
  PE_R080_MASK,
  PE_R079_MASK,
  PE_R078_MASK,
  PE_R077_MASK,
  PE_R076_MASK,
  PE_R075_MASK,
  PE_R074_MASK,
  PE_R073_MASK,
  PE_R072_MASK,
  PE_R071_MASK,
  PE_R070_MASK,
  PE_R069_MASK,
  PE_R068_MASK,
  PE_R067_MASK,
  PE_R066_MASK,
  PE_R065_MASK,
  PE_R064_MASK,
  PE_R063_MASK,
  PE_R062_MASK,
  PE_R061_MASK,
  PE_R060_MASK,
  PE_R059_MASK,
  PE_R058_MASK,
  PE_R057_MASK,
  PE_R056_MASK,
  PE_R055_MASK,
  PE_R054_MASK,
  PE_R053_MASK,
  PE_R052_MASK,
  PE_R051_MASK,
  PE_R050_MASK,
  PE_R049_MASK,
  PE_R048_MASK,
  PE_R047_MASK,
  PE_R046_MASK,
  PE_R045_MASK,
  PE_R044_MASK,
  PE_R043_MASK,
  PE_R042_MASK,
  PE_R041_MASK,
  PE_R040_MASK,
  PE_R039_MASK,
  PE_R038_MASK,
  PE_R037_MASK,
  PE_R036_MASK,
  PE_R035_MASK,
  PE_R034_MASK,
  PE_R033_MASK,
  PE_R032_MASK,
  PE_R031_MASK,
  PE_R030_MASK,
  PE_R029_MASK,
  PE_R028_MASK,
  PE_R027_MASK,
  PE_R026_MASK,
  PE_R025_MASK,
  PE_R024_MASK,
  PE_R023_MASK,
  PE_R022_MASK,
  PE_R021_MASK,
  PE_R020_MASK,
  PE_R019_MASK,
  PE_R018_MASK,
  PE_R017_MASK,
  PE_R016_MASK,
  PE_R015_MASK,
  PE_R014_MASK,
  PE_R013_MASK,
  PE_R012_MASK,
  PE_R011_MASK,
  PE_R010_MASK,
  PE_R009_MASK,
  PE_R008_MASK,
  PE_R007_MASK,
  PE_R006_MASK,
  PE_R005_MASK,
  PE_R004_MASK,
  PE_R003_MASK,
  PE_R002_MASK,
  PE_R001_MASK,
  PE_R000_MASK
};
localparam [PE_ROWS*PE_ACT_W-1:0] PE_ROW_ACT = {
  PE_R091_ACT,
  PE_R090_ACT,
  PE_R089_ACT,
  PE_R088_ACT,
  PE_R087_ACT,
  PE_R086_ACT,
  PE_R085_ACT,
  PE_R084_ACT,
  PE_R083_ACT,
  PE_R082_ACT,
  PE_R081_ACT,
  PE_R080_ACT,
  PE_R079_ACT,
  PE_R078_ACT,
  PE_R077_ACT,
  PE_R076_ACT,
  PE_R075_ACT,
  PE_R074_ACT,
  PE_R073_ACT,
  PE_R072_ACT,
  PE_R071_ACT,
  PE_R070_ACT,
  PE_R069_ACT,
  PE_R068_ACT,
  PE_R067_ACT,
  PE_R066_ACT,
  PE_R065_ACT,
  PE_R064_ACT,
  PE_R063_ACT,
  PE_R062_ACT,
  PE_R061_ACT,
  PE_R060_ACT,
  PE_R059_ACT,
  PE_R058_ACT,
  PE_R057_ACT,
  PE_R056_ACT,
  PE_R055_ACT,
  PE_R054_ACT,
  PE_R053_ACT,
  PE_R052_ACT,
  PE_R051_ACT,
  PE_R050_ACT,
  PE_R049_ACT,
  PE_R048_ACT,
  PE_R047_ACT,
  PE_R046_ACT,
  PE_R045_ACT,
  PE_R044_ACT,
  PE_R043_ACT,
  PE_R042_ACT,
  PE_R041_ACT,
  PE_R040_ACT,
  PE_R039_ACT,
  PE_R038_ACT,
  PE_R037_ACT,
  PE_R036_ACT,
  PE_R035_ACT,
  PE_R034_ACT,
  PE_R033_ACT,
  PE_R032_ACT,
  PE_R031_ACT,
  PE_R030_ACT,
  PE_R029_ACT,
  PE_R028_ACT,
  PE_R027_ACT,
  PE_R026_ACT,
  PE_R025_ACT,
  PE_R024_ACT,
  PE_R023_ACT,
  PE_R022_ACT,
  PE_R021_ACT,
  PE_R020_ACT,
  PE_R019_ACT,
  PE_R018_ACT,
  PE_R017_ACT,
  PE_R016_ACT,
  PE_R015_ACT,
  PE_R014_ACT,
  PE_R013_ACT,
  PE_R012_ACT,
  PE_R011_ACT,
  PE_R010_ACT,
  PE_R009_ACT,
  PE_R008_ACT,
  PE_R007_ACT,
  PE_R006_ACT,
  PE_R005_ACT,
  PE_R004_ACT,
  PE_R003_ACT,
  PE_R002_ACT,
  PE_R001_ACT,
  PE_R000_ACT
};
localparam [PE_ROWS*PE_RULE_IDX_W-1:0] PE_ROW_RULE = {
  PE_R091_RULE,
  PE_R090_RULE,
  PE_R089_RULE,
  PE_R088_RULE,
  PE_R087_RULE,
  PE_R086_RULE,
  PE_R085_RULE,
  PE_R084_RULE,
  PE_R083_RULE,
  PE_R082_RULE,
  PE_R081_RULE,
  PE_R080_RULE,
  PE_R079_RULE,
  PE_R078_RULE,
  PE_R077_RULE,
  PE_R076_RULE,
  PE_R075_RULE,
  PE_R074_RULE,
  PE_R073_RULE,
  PE_R072_RULE,
  PE_R071_RULE,
  PE_R070_RULE,
  PE_R069_RULE,
  PE_R068_RULE,
  PE_R067_RULE,
  PE_R066_RULE,
  PE_R065_RULE,
  PE_R064_RULE,
  PE_R063_RULE,
  PE_R062_RULE,
  PE_R061_RULE,
  PE_R060_RULE,
  PE_R059_RULE,
  PE_R058_RULE,
  PE_R057_RULE,
  PE_R056_RULE,
  PE_R055_RULE,
  PE_R054_RULE,
  PE_R053_RULE,
  PE_R052_RULE,
  PE_R051_RULE,
  PE_R050_RULE,
  PE_R049_RULE,
  PE_R048_RULE,
  PE_R047_RULE,
  PE_R046_RULE,
  PE_R045_RULE,
  PE_R044_RULE,
  PE_R043_RULE,
  PE_R042_RULE,
  PE_R041_RULE,
  PE_R040_RULE,
  PE_R039_RULE,
  PE_R038_RULE,
  PE_R037_RULE,
  PE_R036_RULE,
  PE_R035_RULE,
  PE_R034_RULE,
  PE_R033_RULE,
  PE_R032_RULE,
  PE_R031_RULE,
  PE_R030_RULE,
  PE_R029_RULE,
  PE_R028_RULE,
  PE_R027_RULE,
  PE_R026_RULE,
  PE_R025_RULE,
  PE_R024_RULE,
  PE_R023_RULE,
  PE_R022_RULE,
  PE_R021_RULE,
  PE_R020_RULE,
  PE_R019_RULE,
  PE_R018_RULE,
  PE_R017_RULE,
  PE_R016_RULE,
  PE_R015_RULE,
  PE_R014_RULE,
  PE_R013_RULE,
  PE_R012_RULE,
  PE_R011_RULE,
  PE_R010_RULE,
  PE_R009_RULE,
  PE_R008_RULE,
  PE_R007_RULE,
  PE_R006_RULE,
  PE_R005_RULE,
  PE_R004_RULE,
  PE_R003_RULE,
  PE_R002_RULE,
  PE_R001_RULE,
  PE_R000_RULE
};

/* verilator lint_on UNUSEDPARAM */
