# ============================================================================
# m44.eqy
# Equivalence of mutant m44 in stk_port_wmerge
# ============================================================================

[gold]
read_slang gold/rtl/common/stk_pkg.sv gold/rtl/common/stk_fifo.sv gold/rtl/port/stk_port_pkg.sv gold/rtl/port/stk_port_wmerge.sv --top stk_port_wmerge
prep -top stk_port_wmerge

[gate]
read_slang gate/rtl/common/stk_pkg.sv gate/rtl/common/stk_fifo.sv gate/rtl/port/stk_port_pkg.sv gate/rtl/port/stk_port_wmerge.sv --top stk_port_wmerge
prep -top stk_port_wmerge

# One partition per matched net, not per bit
[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
