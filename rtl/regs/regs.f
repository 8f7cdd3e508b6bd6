rtl/regs/ehn_regs_core.v
rtl/regs/ehn_regs.v
