-f rtl/regs/regs.f
dv/unit/regs/regs_tb_if.sv
dv/unit/regs/regs_model_pkg.sv
dv/unit/regs/regs_env_pkg.sv
dv/unit/regs/tb_cht_regs.sv
dv/formal/regs/cht_regs_swap_sva.sv
