rtl/common/ehn_first_one.v
rtl/common/ehn_onehot_enc.v
rtl/common/ehn_prio_enc.v
rtl/common/ehn_parity.v
rtl/common/ehn_sync.v
rtl/common/ehn_rst_sync.v
rtl/common/ehn_cdc_hs.v
rtl/common/ehn_cdc_rr.v
rtl/common/ehn_popcount.v
rtl/common/ehn_clk_gate.v
rtl/common/ehn_pipe_reg.v
rtl/common/ehn_skid.v
rtl/common/ehn_fifo.v
rtl/common/ehn_rr_arb.v
rtl/common/ehn_wrr_arb.v
rtl/common/ehn_secded_enc.v
rtl/common/ehn_secded_dec.v
rtl/common/tech/asap7/ehn_asap7_ram_1p_tile.v
rtl/common/tech/asap7/ehn_asap7_ram_2p_tile.v
rtl/common/ehn_ram_1p.v
rtl/common/ehn_ram_2p.v
