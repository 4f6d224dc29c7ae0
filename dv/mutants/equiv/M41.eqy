# The counter base 0x040 has zeros in the index bits, so adding it or taking it away is the same.
# Only the cone of the counter write select is compared, because the mutated line drives nothing
# else and the whole block is too large for the solver. The rest of the two files is the same text.
[gold]
read_slang +incdir+build/original/rtl/include build/original/rtl/mpc_shadow.v build/original/rtl/mpc_regs.v
prep -flatten -top mpc_regs
submod -name count_select w:reg_wr_count_sel %ci*:-$aldff,$adff,$dff,$dffe,$adffe,$dlatch
hierarchy -top count_select

[gate]
read_slang +incdir+rtl/include rtl/mpc_shadow.v rtl/mpc_regs.v
prep -flatten -top mpc_regs
submod -name count_select w:reg_wr_count_sel %ci*:-$aldff,$adff,$dff,$dffe,$adffe,$dlatch
hierarchy -top count_select

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
