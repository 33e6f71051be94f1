# ============================================================================
# m03.eqy
# Equivalence of mutant m03 in stk_amap
# ============================================================================

[gold]
read_slang gold/rtl/common/stk_pkg.sv gold/rtl/amap/stk_amap_pkg.sv gold/rtl/amap/stk_amap.sv --top stk_amap
prep -top stk_amap

[gate]
read_slang gate/rtl/common/stk_pkg.sv gate/rtl/amap/stk_amap_pkg.sv gate/rtl/amap/stk_amap.sv --top stk_amap
prep -top stk_amap

# One partition per matched net, not per bit
[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
