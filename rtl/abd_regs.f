+incdir+rtl
rtl/regs/abd_regs.v
