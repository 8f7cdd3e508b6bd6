+incdir+rtl/protocol
rtl/protocol/ehn_pe_popcnt.v
rtl/protocol/ehn_pe_first_port.v
rtl/protocol/ehn_pe_match.v
rtl/protocol/ehn_pe.v
