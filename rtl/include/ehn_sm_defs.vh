// ehn_sm_defs.vh: encodings of the safety manager's interfaces (doc/units/safety.rst):
// the timeout kinds of the timeout report to the tracker. Included inside a module body;
// localparams only, no include guard.

// Every module includes the whole file and uses a few of its names, so the
// unused-parameter lint is off inside this file only.
/* verilator lint_off UNUSEDPARAM */

// Timeout kinds (tmo_err_kind_o, and the order of the per-kind timers)
localparam TMO_KIND_W = 2;
localparam TMO_KINDS  = 3;
localparam [TMO_KIND_W-1:0] TMO_REQ = 2'd0;  // allocation to free: reported only
localparam [TMO_KIND_W-1:0] TMO_SNP = 2'd1;  // snoops issued to the last answer counted
localparam [TMO_KIND_W-1:0] TMO_MEM = 2'd2;  // AR or AW issued to the last R beat or B

// Timer age codes (3 bits per entry and kind)
localparam TMO_AGE_W = 3;
localparam [TMO_AGE_W-1:0] TMO_AGE_IDLE  = 3'd0;  // not timing
localparam [TMO_AGE_W-1:0] TMO_AGE_START = 3'd1;  // set by the start event
localparam [TMO_AGE_W-1:0] TMO_AGE_DUE   = 3'd6;  // five ticks after the start: timed out
localparam [TMO_AGE_W-1:0] TMO_AGE_FIRED = 3'd7;  // picked and reported, until the stop

/* verilator lint_on UNUSEDPARAM */
