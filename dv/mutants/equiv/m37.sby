# ============================================================================
# m37.sby
# Unbounded miter proof of mutant m37 in stk_power
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang gold_pkg.sv gold_power.sv --top stk_power
rename stk_power stk_power_gold
read_slang gate_pkg.sv gate_power.sv --top stk_power
rename stk_power stk_power_gate
read_slang gold_pkg.sv m37_miter.sv --top m37_miter
prep -top m37_miter

[files]
gold_pkg.sv   gold/rtl/common/stk_pkg.sv
gold_power.sv gold/rtl/ref/stk_power.sv
gate_pkg.sv   gate/rtl/common/stk_pkg.sv
gate_power.sv gate/rtl/ref/stk_power.sv
m37_miter.sv
