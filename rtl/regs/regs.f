+incdir+rtl/include
rtl/regs/gk_regs_counters.v
rtl/regs/gk_regs_commit.v
rtl/regs/gk_regs_errors.v
rtl/regs/gk_regs.v
