rtl/common/cht_pkg.sv
rtl/qm/cht_qm_pkg.sv
rtl/common/cht_ram_1r1w.sv
dv/unit/qm/cht_qm_admit_ram.sv
rtl/qm/cht_qm_admit.sv
dv/unit/qm/cht_qm_admit_shell.sv
dv/unit/qm/cht_qm_admit_netlist_tb.v
