# =============================================================================
# row40.eqy : equivalence of mutant row 40 with the register counters
# =============================================================================

[gold]
read_slang -D SYNTHESIS gold/common/cht_pkg.sv gold/regs/cht_regs_counters.sv --top cht_regs_counters
prep -top cht_regs_counters

[gate]
read_slang -D SYNTHESIS gate/common/cht_pkg.sv gate/regs/cht_regs_counters.sv --top cht_regs_counters
prep -top cht_regs_counters

[strategy sat]
use sat
depth 5
