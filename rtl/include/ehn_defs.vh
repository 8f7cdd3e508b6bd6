// ehn_defs.vh: fixed widths and encodings of the Ermine-HN coherent port, the
// directory and the protocol engine. Included inside a module body, after the
// module's own parameters; it declares localparams only and has no include guard
// so that every module that includes it gets its own copy.
// The testbench reads the same names from this file (dv/env/ehn_defs.py parses it).
// Specification: doc/coherent_port.rst and doc/protocol.rst.

// Every module includes the whole file and uses a few of its names, so the
// unused-parameter lint is off inside this file only (waiver listed in lint/).
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// Cache line and coherent-port data beat
// ---------------------------------------------------------------------------
localparam EHN_LINE_BYTES     = 64;   // cache line size
localparam EHN_LINE_OFF_W     = 6;    // byte offset within a line
localparam EHN_BEAT_W         = 256;  // coherent-port and memory-port data beat
localparam EHN_BEATS          = 2;    // beats per line
localparam EHN_BEAT_IDX_W     = 1;    // beat index field
localparam EHN_BEAT_BE_W      = 32;   // byte enables per beat
localparam EHN_LINE_W         = 512;  // a whole line
localparam EHN_LINE_BE_W      = 64;   // byte enables per line
localparam EHN_DAT_LANE_W     = 64;   // data bits covered by one data parity bit
localparam EHN_DAT_PAR_W      = 4;    // data parity bits per beat (one per 64-bit lane)

// ---------------------------------------------------------------------------
// Coherent-port field widths
// ---------------------------------------------------------------------------
localparam CCP_PORT_W         = 4;    // coherent port index (up to 16 ports)
localparam CCP_TXN_W          = 6;    // requester transaction ID (64 per client)
localparam CCP_HID_W          = 7;    // home ID: tracker entry index (up to 128)
localparam CCP_REQ_OPC_W      = 4;
localparam CCP_SNP_OPC_W      = 2;
localparam CCP_RSP_OPC_W      = 3;
localparam CCP_DAT_OPC_W      = 2;
localparam CCP_GRANT_W        = 3;
localparam CCP_ACK_W          = 5;    // ack count, 0..16
localparam CCP_AOP_W          = 4;    // far-atomic operation
localparam CCP_ASIZE_W        = 1;    // far-atomic operand size
// Write-data slots per port (requests with data in flight, doc/coherent_port.rst ordering
// rule 5). A PutM holds its slot from REQ to PUT_ACK, about 18 cycles at an idle home, so a
// port writes back at most CCP_WD_SLOTS / 18 lines per cycle: four slots let eight ports
// keep two memory ports' writes busy (one line per two cycles each), where two did not.
localparam CCP_WD_SLOTS       = 4;
localparam CCP_WD_SLOT_W      = 2;
localparam CCP_HRSP_Q_DEPTH   = 4;    // home-to-client RSP queue per port and source

// ---------------------------------------------------------------------------
// Request channel opcodes (client to home)
// ---------------------------------------------------------------------------
localparam [CCP_REQ_OPC_W-1:0] REQ_GETS   = 4'd0;  // read, shared or exclusive grant
localparam [CCP_REQ_OPC_W-1:0] REQ_GETM   = 4'd1;  // read for ownership
localparam [CCP_REQ_OPC_W-1:0] REQ_PUTS   = 4'd2;  // clean replacement of S or F
localparam [CCP_REQ_OPC_W-1:0] REQ_PUTE   = 4'd3;  // clean replacement of E, no data
localparam [CCP_REQ_OPC_W-1:0] REQ_PUTM   = 4'd4;  // dirty replacement of M, with data
localparam [CCP_REQ_OPC_W-1:0] REQ_PUTO   = 4'd5;  // replacement of O, with data
localparam [CCP_REQ_OPC_W-1:0] REQ_GETV   = 4'd6;  // untracked read (RC acquire, I/O read-once)
localparam [CCP_REQ_OPC_W-1:0] REQ_PUTV   = 4'd7;  // masked write (RC release, I/O write-unique)
localparam [CCP_REQ_OPC_W-1:0] REQ_ATOMIC = 4'd8;  // far atomic, operand on the data channel
// 4'd9 to 4'd15 are illegal on the REQ link.
// Home-internal: back-invalidation of a snoop-filter victim (tracker victim entries only).
localparam [CCP_REQ_OPC_W-1:0] REQ_EVICT  = 4'd15;
// Home-internal: the error completion's directory repair (tracker). The port that the
// lookup's txnid field names leaves the line (RMV_I), or keeps it in S (RMV_S).
localparam [CCP_REQ_OPC_W-1:0] REQ_RMV_I  = 4'd14;
localparam [CCP_REQ_OPC_W-1:0] REQ_RMV_S  = 4'd13;

// ---------------------------------------------------------------------------
// Snoop channel opcodes (home to client)
// ---------------------------------------------------------------------------
localparam [CCP_SNP_OPC_W-1:0] SNP_FWD_GETS = 2'd0;
localparam [CCP_SNP_OPC_W-1:0] SNP_FWD_GETM = 2'd1;
localparam [CCP_SNP_OPC_W-1:0] SNP_INV      = 2'd2;
// 2'd3 is illegal.

// ---------------------------------------------------------------------------
// Response channel opcodes, home to client
// ---------------------------------------------------------------------------
localparam [CCP_RSP_OPC_W-1:0] RSPH_PUT_ACK = 3'd0;  // replacement done
localparam [CCP_RSP_OPC_W-1:0] RSPH_INV_ACK = 3'd1;  // a sharer's Inv-Ack, relayed
localparam [CCP_RSP_OPC_W-1:0] RSPH_RETRY   = 3'd2;  // request not taken, wait for a credit
localparam [CCP_RSP_OPC_W-1:0] RSPH_CREDIT  = 3'd3;  // credit grant: resend one retried request
localparam [CCP_RSP_OPC_W-1:0] RSPH_COMP    = 3'd4;  // masked write or dataless atomic done
localparam [CCP_RSP_OPC_W-1:0] RSPH_GRANT   = 3'd5;  // permission without data, with ack count
localparam [CCP_RSP_OPC_W-1:0] RSPH_ERR     = 3'd6;  // request failed, closes it
// 3'd7 is illegal.
// Credit class, in the grant field of RSPH_RETRY and RSPH_CREDIT
localparam [CCP_GRANT_W-1:0] CRD_GET = 3'd0;  // GetS, GetM, GetV, ATOMIC
localparam [CCP_GRANT_W-1:0] CRD_PUT = 3'd1;  // PutS, PutE, PutM, PutO, PutV

// ---------------------------------------------------------------------------
// Response channel opcodes, client to home
// ---------------------------------------------------------------------------
localparam [CCP_RSP_OPC_W-1:0] RSPC_INV_ACK  = 3'd0;  // invalidated, no data
localparam [CCP_RSP_OPC_W-1:0] RSPC_SNP_ACK  = 3'd1;  // forward found no line (crossed a Put)
localparam [CCP_RSP_OPC_W-1:0] RSPC_COMP_ACK = 3'd2;  // requester completion, closes the entry
// 3'd3 to 3'd7 are illegal.

// ---------------------------------------------------------------------------
// Data channel opcodes
// ---------------------------------------------------------------------------
localparam [CCP_DAT_OPC_W-1:0] DATH_DATA      = 2'd0;  // home to client: line for a request
localparam [CCP_DAT_OPC_W-1:0] DATC_WR_DATA   = 2'd0;  // client to home: data of a request
localparam [CCP_DAT_OPC_W-1:0] DATC_SNP_CLEAN = 2'd1;  // client to home: forward data, clean
localparam [CCP_DAT_OPC_W-1:0] DATC_SNP_DIRTY = 2'd2;  // client to home: forward data, dirty

// ---------------------------------------------------------------------------
// Grant carried with DATA and GRANT: the state the requester installs
// ---------------------------------------------------------------------------
localparam [CCP_GRANT_W-1:0] GRANT_S    = 3'd0;
localparam [CCP_GRANT_W-1:0] GRANT_E    = 3'd1;
localparam [CCP_GRANT_W-1:0] GRANT_M    = 3'd2;
localparam [CCP_GRANT_W-1:0] GRANT_F    = 3'd3;
localparam [CCP_GRANT_W-1:0] GRANT_V    = 3'd4;  // release-consistency or untracked copy
localparam [CCP_GRANT_W-1:0] GRANT_NONE = 3'd5;  // value only (atomic old value), not cached

// ---------------------------------------------------------------------------
// Far-atomic operations and sizes
// ---------------------------------------------------------------------------
localparam [CCP_AOP_W-1:0] AOP_ADD  = 4'd0;
localparam [CCP_AOP_W-1:0] AOP_AND  = 4'd1;
localparam [CCP_AOP_W-1:0] AOP_OR   = 4'd2;
localparam [CCP_AOP_W-1:0] AOP_XOR  = 4'd3;
localparam [CCP_AOP_W-1:0] AOP_SWAP = 4'd4;
localparam [CCP_AOP_W-1:0] AOP_CAS  = 4'd5;
localparam [CCP_AOP_W-1:0] AOP_SMIN = 4'd6;
localparam [CCP_AOP_W-1:0] AOP_SMAX = 4'd7;
localparam [CCP_AOP_W-1:0] AOP_UMIN = 4'd8;
localparam [CCP_AOP_W-1:0] AOP_UMAX = 4'd9;
localparam [CCP_ASIZE_W-1:0] ASIZE_32 = 1'b0;
localparam [CCP_ASIZE_W-1:0] ASIZE_64 = 1'b1;

// ---------------------------------------------------------------------------
// Client classes (HN_PORTCFGn.CLASS) and directory modes (HN_MODE.PROTO)
// ---------------------------------------------------------------------------
localparam CLASS_W = 1;
localparam [CLASS_W-1:0] CLASS_MESI = 1'b0;  // MESI-class client (states per HN_MODE.PROTO)
localparam [CLASS_W-1:0] CLASS_RC   = 1'b1;  // release-consistency client (V and I)
localparam PROTO_W = 2;
localparam [PROTO_W-1:0] PROTO_MESI  = 2'd0;
localparam [PROTO_W-1:0] PROTO_MOESI = 2'd1;
localparam [PROTO_W-1:0] PROTO_MESIF = 2'd2;
// 2'd3 is reserved and behaves as MESI.

// ---------------------------------------------------------------------------
// Request source: bit 4 clear for coherent port src[3:0], set for I/O port src[2:0]
// ---------------------------------------------------------------------------
localparam SRC_W    = 5;
localparam SRC_IO_B = 4;

// ---------------------------------------------------------------------------
// Directory (snoop-filter entry) states
// ---------------------------------------------------------------------------
localparam DIR_ST_W = 3;
localparam [DIR_ST_W-1:0] DIR_I  = 3'd0;  // way empty: no client holds the line
localparam [DIR_ST_W-1:0] DIR_S  = 3'd1;  // one or more clean sharers, memory current
localparam [DIR_ST_W-1:0] DIR_EM = 3'd2;  // one owner in E or M (silent E-to-M upgrade)
localparam [DIR_ST_W-1:0] DIR_O  = 3'd3;  // MOESI: dirty owner, possibly sharers
localparam [DIR_ST_W-1:0] DIR_F  = 3'd4;  // MESIF: clean sharers, owner field is the forwarder
// Busy: the way's line is a back-invalidation victim; tag, owner and sharers are kept.
// Code 7 is DIR_BO in MESI and MOESI and DIR_BF in MESIF: DIR_O never exists in MESIF and
// DIR_F exists only there, so one code serves both and HN_MODE.PROTO tells them apart.
localparam [DIR_ST_W-1:0] DIR_BS = 3'd5;  // busy, was DIR_S: Inv every holder
localparam [DIR_ST_W-1:0] DIR_BE = 3'd6;  // busy, was DIR_EM: recall from the owner
localparam [DIR_ST_W-1:0] DIR_BO = 3'd7;  // busy, was DIR_O: recall, Inv the other holders
localparam [DIR_ST_W-1:0] DIR_BF = 3'd7;  // MESIF: busy, was DIR_F: owner is the forwarder

// ---------------------------------------------------------------------------
// Abstract tuple <permission, data state, coherence> (SYNAPSE, Section V-A)
// ---------------------------------------------------------------------------
localparam ABS_OP_W   = 2;
localparam ABS_DATA_W = 2;
localparam ABS_COH_W  = 1;
localparam ABS_W      = 5;   // {op, data, coh}
localparam [ABS_OP_W-1:0]   ABS_OP_NONE = 2'd0;
localparam [ABS_OP_W-1:0]   ABS_OP_RD   = 2'd1;
localparam [ABS_OP_W-1:0]   ABS_OP_WR   = 2'd2;
localparam [ABS_OP_W-1:0]   ABS_OP_RDWR = 2'd3;
localparam [ABS_DATA_W-1:0] ABS_DATA_NP    = 2'd0;  // not present, or no data carried
localparam [ABS_DATA_W-1:0] ABS_DATA_CLEAN = 2'd1;
localparam [ABS_DATA_W-1:0] ABS_DATA_DIRTY = 2'd2;
localparam [ABS_COH_W-1:0]  ABS_NCO = 1'b0;
localparam [ABS_COH_W-1:0]  ABS_CO  = 1'b1;

// ---------------------------------------------------------------------------
// Memory port
// ---------------------------------------------------------------------------
localparam MEM_ID_W       = 8;   // ARID: tracker index; AWID: write-back buffer index
localparam MEM_AWUSER_W   = 1;   // AWUSER[0]: the written line is poisoned
localparam AXI_LEN_W      = 8;
localparam AXI_SIZE_W     = 3;
localparam AXI_BURST_W    = 2;
localparam AXI_CACHE_W    = 4;
localparam AXI_PROT_W     = 3;
localparam AXI_QOS_W      = 4;
localparam AXI_RESP_W     = 2;
localparam [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'd0;
localparam [AXI_BURST_W-1:0] AXI_BURST_INCR  = 2'd1;
localparam [AXI_BURST_W-1:0] AXI_BURST_WRAP  = 2'd2;
localparam [AXI_RESP_W-1:0]  AXI_RESP_OKAY   = 2'd0;
localparam [AXI_RESP_W-1:0]  AXI_RESP_EXOKAY = 2'd1;
localparam [AXI_RESP_W-1:0]  AXI_RESP_SLVERR = 2'd2;
localparam [AXI_RESP_W-1:0]  AXI_RESP_DECERR = 2'd3;
// Memory interface fault event kinds (flt_r_kind, flt_b_kind)
localparam MIF_FLT_R_KIND_W = 1;
localparam MIF_FLT_B_KIND_W = 2;
localparam [MIF_FLT_R_KIND_W-1:0] MIF_FLT_R_RESP  = 1'd0;  // RRESP SLVERR or DECERR
localparam [MIF_FLT_R_KIND_W-1:0] MIF_FLT_R_STRAY = 1'd1;  // RID not outstanding, or RLAST off
localparam [MIF_FLT_B_KIND_W-1:0] MIF_FLT_B_RETRY = 2'd0;  // B error, write issued again
localparam [MIF_FLT_B_KIND_W-1:0] MIF_FLT_B_LOST  = 2'd1;  // B error on the retry: abandoned
localparam [MIF_FLT_B_KIND_W-1:0] MIF_FLT_B_STRAY = 2'd2;  // BID not awaiting B
localparam [MIF_FLT_B_KIND_W-1:0] MIF_FLT_B_LATE  = 2'd3;  // B of a write ended by the timeout

// ---------------------------------------------------------------------------
// Fault sources (bit positions of HN_FLT_EN and HN_FLT_STATUS)
// ---------------------------------------------------------------------------
localparam FLT_N            = 12;
localparam FLT_CCP_PARITY   = 0;  // parity error on a coherent-port channel
localparam FLT_CCP_ILLEGAL  = 1;  // illegal opcode, ID or message for the port's state
localparam FLT_SF_CORR      = 2;  // snoop filter single-bit error, corrected
localparam FLT_SF_UNCORR    = 3;  // snoop filter double-bit error
localparam FLT_REQ_TMO      = 4;  // transaction exceeded HN_TMO_REQ
localparam FLT_SNP_TMO      = 5;  // snoop response exceeded HN_TMO_SNP
localparam FLT_MEM_TMO      = 6;  // memory response exceeded HN_TMO_MEM
localparam FLT_MEM_RESP     = 7;  // SLVERR or DECERR on a memory port
localparam FLT_IOP_PROTO    = 8;  // I/O port request the bridge cannot serve
localparam FLT_DIR_STATE    = 9;  // illegal directory state read
localparam FLT_CCP_TMO      = 10;  // coherent-port ingress head, write-data slot or credit held
                                   // past its bound (retired with an error answer, or reclaimed)
localparam FLT_DIR_TAG      = 11;  // snoop-filter way whose tag is lost (its set fenced)

// ---------------------------------------------------------------------------
// Protocol-engine action encodings (doc/architecture.rst, protocol engine action)
// ---------------------------------------------------------------------------
localparam DSRC_W = 2;
localparam [DSRC_W-1:0] DSRC_NONE  = 2'd0;  // no data to the requester
localparam [DSRC_W-1:0] DSRC_MEM   = 2'd1;  // memory (or write-back buffer) data
localparam [DSRC_W-1:0] DSRC_OWNER = 2'd2;  // forwarded from the owner or forwarder
localparam RSPK_W = 3;
localparam [RSPK_W-1:0] RSPK_NONE    = 3'd0;
localparam [RSPK_W-1:0] RSPK_DATA    = 3'd1;  // DATA on the DAT channel, with grant and acks
localparam [RSPK_W-1:0] RSPK_GRANT   = 3'd2;  // GRANT on the RSP channel, no data
localparam [RSPK_W-1:0] RSPK_PUT_ACK = 3'd3;  // PUT_ACK (after the write is accepted)
localparam [RSPK_W-1:0] RSPK_COMP    = 3'd4;  // COMP (after the write is accepted)
localparam [RSPK_W-1:0] RSPK_ERR     = 3'd5;  // RSPH_ERR: request failed
// Wait of a miss that found no empty way (act_wait, with act_sf_full)
localparam WAIT_W = 2;
localparam [WAIT_W-1:0] WAIT_NOW = 2'd0;  // look up again at once
localparam [WAIT_W-1:0] WAIT_SET = 2'd1;  // until an update empties a way of the set
localparam [WAIT_W-1:0] WAIT_VIC = 2'd2;  // until a victim entry frees
localparam SNPK_W = 2;
localparam [SNPK_W-1:0] SNPK_NONE     = 2'd0;
localparam [SNPK_W-1:0] SNPK_FWD_GETS = 2'd1;
localparam [SNPK_W-1:0] SNPK_FWD_GETM = 2'd2;

/* verilator lint_on UNUSEDPARAM */
