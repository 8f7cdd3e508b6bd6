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

// Time base: step = ceil(HN_TMO / 2^TMO_STEP_SH); a timer is due 2^TMO_STEP_SH + 1 ticks
// after its start (the first tick comes 1 to step cycles after the start)
localparam TMO_STEP_SH = 3;

// Timer age codes (4 bits per entry and kind)
localparam TMO_AGE_W = 4;
localparam [TMO_AGE_W-1:0] TMO_AGE_IDLE  = 4'd0;   // not timing
localparam [TMO_AGE_W-1:0] TMO_AGE_START = 4'd1;   // set by the start event
localparam [TMO_AGE_W-1:0] TMO_AGE_DUE   = 4'd10;  // nine ticks after the start: timed out
localparam [TMO_AGE_W-1:0] TMO_AGE_FIRED = 4'd11;  // picked and reported, until the stop

// Fault records from the record stage: events of one source in one cycle
localparam FLT_NUM_W = 5;

/* verilator lint_on UNUSEDPARAM */
