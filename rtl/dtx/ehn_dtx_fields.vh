// ehn_dtx_fields.vh: field layouts shared by the direct-transfer modules. Included inside a
// module body after ehn_defs.vh; localparams only.
// A module uses a part of these names: the unused-parameter lint is off inside this file only.
/* verilator lint_off UNUSEDPARAM */

// Destination kind of a routed record: a coherent port's DAT link, an I/O port's line stream
// to the I/O bridge, or the atomic unit's line input.
localparam DTX_KIND_W = 2;
localparam [DTX_KIND_W-1:0] DTX_KIND_CCP = 2'd0;
localparam [DTX_KIND_W-1:0] DTX_KIND_IOP = 2'd1;
localparam [DTX_KIND_W-1:0] DTX_KIND_AT = 2'd2;

// Routing-table destination fields, least significant first:
// {kind, port, txnid, grant, ack_cnt}; port is the coherent or I/O port index of its kind
localparam DTX_INFO_ACK_LSB = 0;
localparam DTX_INFO_GRANT_LSB = DTX_INFO_ACK_LSB + CCP_ACK_W;
localparam DTX_INFO_TXN_LSB = DTX_INFO_GRANT_LSB + CCP_GRANT_W;
localparam DTX_INFO_PORT_LSB = DTX_INFO_TXN_LSB + CCP_TXN_W;
localparam DTX_INFO_KIND_LSB = DTX_INFO_PORT_LSB + CCP_PORT_W;
localparam DTX_INFO_W = DTX_INFO_KIND_LSB + DTX_KIND_W;

// Assembled line as it arrives, least significant first:
// {beat 1 poison, beat 1 data, beat 0 poison, beat 0 data}
localparam DTX_RL_D0_LSB = 0;
localparam DTX_RL_P0_B = DTX_RL_D0_LSB + EHN_BEAT_W;
localparam DTX_RL_D1_LSB = DTX_RL_P0_B + 1;
localparam DTX_RL_P1_B = DTX_RL_D1_LSB + EHN_BEAT_W;
localparam DTX_RL_W = DTX_RL_P1_B + 1;

// One beat of a queued line, least significant first: {cpar, poison, dpar, data}
localparam DTX_QB_DATA_LSB = 0;
localparam DTX_QB_DPAR_LSB = DTX_QB_DATA_LSB + EHN_BEAT_W;
localparam DTX_QB_POISON_B = DTX_QB_DPAR_LSB + EHN_DAT_PAR_W;
localparam DTX_QB_CPAR_B = DTX_QB_POISON_B + 1;
localparam DTX_QB_W = DTX_QB_CPAR_B + 1;

// A line in a destination queue, formatted for the DAT link, least significant first:
// {txnid, hid, grant, ack_cnt, beat 1, beat 0}
localparam DTX_Q_B0_LSB = 0;
localparam DTX_Q_B1_LSB = DTX_Q_B0_LSB + DTX_QB_W;
localparam DTX_Q_ACK_LSB = DTX_Q_B1_LSB + DTX_QB_W;
localparam DTX_Q_GRANT_LSB = DTX_Q_ACK_LSB + CCP_ACK_W;
localparam DTX_Q_HID_LSB = DTX_Q_GRANT_LSB + CCP_GRANT_W;
localparam DTX_Q_TXN_LSB = DTX_Q_HID_LSB + CCP_HID_W;
localparam DTX_Q_W = DTX_Q_TXN_LSB + CCP_TXN_W;

// Bits covered by the DAT control parity: {opcode, txnid, hid, grant, ack_cnt, beat, poison, err}
localparam DTX_CPAR_W = CCP_DAT_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W +
                        EHN_BEAT_IDX_W + 2;

/* verilator lint_on UNUSEDPARAM */
