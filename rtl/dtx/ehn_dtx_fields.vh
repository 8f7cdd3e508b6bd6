// ehn_dtx_fields.vh: field layouts shared by the direct-transfer modules (ehn_dtx,
// ehn_dtx_strm). Included inside a module body after ehn_defs.vh; localparams only.
// A module uses a part of these names: the unused-parameter lint is off inside this file only.
/* verilator lint_off UNUSEDPARAM */

// Routing-table destination fields, least significant first: {port, txnid, grant, ack_cnt}
localparam DTX_INFO_ACK_LSB = 0;
localparam DTX_INFO_GRANT_LSB = DTX_INFO_ACK_LSB + CCP_ACK_W;
localparam DTX_INFO_TXN_LSB = DTX_INFO_GRANT_LSB + CCP_GRANT_W;
localparam DTX_INFO_PORT_LSB = DTX_INFO_TXN_LSB + CCP_TXN_W;
localparam DTX_INFO_W = DTX_INFO_PORT_LSB + CCP_PORT_W;

// Beat payload offered to a DAT link, least significant first:
// {txnid, hid, grant, ack_cnt, beat, poison, dpar, cpar, data}
localparam DTX_DAT_DATA_LSB = 0;
localparam DTX_DAT_CPAR_LSB = DTX_DAT_DATA_LSB + EHN_BEAT_W;
localparam DTX_DAT_DPAR_LSB = DTX_DAT_CPAR_LSB + 1;
localparam DTX_DAT_POISON_LSB = DTX_DAT_DPAR_LSB + EHN_DAT_PAR_W;
localparam DTX_DAT_BEAT_LSB = DTX_DAT_POISON_LSB + 1;
localparam DTX_DAT_ACK_LSB = DTX_DAT_BEAT_LSB + EHN_BEAT_IDX_W;
localparam DTX_DAT_GRANT_LSB = DTX_DAT_ACK_LSB + CCP_ACK_W;
localparam DTX_DAT_HID_LSB = DTX_DAT_GRANT_LSB + CCP_GRANT_W;
localparam DTX_DAT_TXN_LSB = DTX_DAT_HID_LSB + CCP_HID_W;
localparam DTX_DAT_W = DTX_DAT_TXN_LSB + CCP_TXN_W;

// Bits covered by the DAT control parity: {opcode, txnid, hid, grant, ack_cnt, beat, poison, err}
localparam DTX_CPAR_W = CCP_DAT_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W +
                        EHN_BEAT_IDX_W + 2;

// Index of a line's last beat
localparam integer DTX_LAST_BEAT_I = EHN_BEATS - 1;
localparam [EHN_BEAT_IDX_W-1:0] DTX_LAST_BEAT = DTX_LAST_BEAT_I[EHN_BEAT_IDX_W-1:0];

/* verilator lint_on UNUSEDPARAM */
