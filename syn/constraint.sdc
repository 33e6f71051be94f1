# ============================================================================
# constraint.sdc
# Controller clock and port delays for every unit
# ============================================================================

# ---- Clock -------------------------------------------------------------------
# ASAP7 libraries are in picoseconds and femtofarads. The period of the
# 360 MHz controller clock is rounded down to a whole picosecond.

set clock_period   2777
set clock_port     [get_ports clk_i]

create_clock -name clk -period $clock_period $clock_port

# ---- Ports -------------------------------------------------------------------
# A unit's ports meet registers or short paths of its neighbour, so each side
# keeps 30 percent of the period at most and 5 percent at least.

set input_ports    [delete_from_list [all_inputs] $clock_port]
set output_ports   [all_outputs]
set io_max         [expr {0.30 * $clock_period}]
set io_min         [expr {0.05 * $clock_period}]

set_input_delay  -clock clk -max $io_max $input_ports
set_input_delay  -clock clk -min $io_min $input_ports
set_output_delay -clock clk -max $io_max $output_ports
set_output_delay -clock clk -min $io_min $output_ports

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load         2.0 $output_ports
