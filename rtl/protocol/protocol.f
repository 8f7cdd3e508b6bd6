+incdir+rtl/protocol
rtl/protocol/ehn_pe_popcnt.v
rtl/protocol/ehn_pe_match.v
rtl/protocol/ehn_pe.v
