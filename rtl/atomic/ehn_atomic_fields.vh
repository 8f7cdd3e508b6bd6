// ehn_atomic_fields.vh: layout of the atomic unit's per-entry record (ehn_atomic,
// ehn_atomic_rec). Included inside a module body after ehn_defs.vh and the PA_W parameter;
// localparams only. A module uses a part of these names: the unused-parameter lint is off
// inside this file only.
/* verilator lint_off UNUSEDPARAM */

// Record, least significant first:
// {operand poison, swap word, operand word, txnid, port, asize, aop, word position, line}
// The operand and swap words are the 64-bit lanes addr[4:3] of their beats; the word position
// is addr[5:2]; the line is addr[PA_W-1:6].
localparam AREC_LINE_W = PA_W - EHN_LINE_OFF_W;
localparam AREC_OFF_W = 4;
localparam AREC_POISON_B = 0;
localparam AREC_SWAP_LSB = AREC_POISON_B + 1;
localparam AREC_OPND_LSB = AREC_SWAP_LSB + 64;
localparam AREC_TXN_LSB = AREC_OPND_LSB + 64;
localparam AREC_PORT_LSB = AREC_TXN_LSB + CCP_TXN_W;
localparam AREC_ASIZE_B = AREC_PORT_LSB + CCP_PORT_W;
localparam AREC_AOP_LSB = AREC_ASIZE_B + CCP_ASIZE_W;
localparam AREC_OFF_LSB = AREC_AOP_LSB + CCP_AOP_W;
localparam AREC_LINE_LSB = AREC_OFF_LSB + AREC_OFF_W;
localparam AREC_W = AREC_LINE_LSB + AREC_LINE_W;

/* verilator lint_on UNUSEDPARAM */
