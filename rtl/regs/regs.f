-f rtl/common/common.f
rtl/regs/cht_regs_apb.sv
rtl/regs/cht_regs_counters.sv
rtl/regs/cht_regs_core.sv
rtl/regs/cht_regs_swap.sv
rtl/regs/cht_regs.sv
