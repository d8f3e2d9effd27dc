# -----------------------------------------------------------------------------
# constraints.sdc
# Layout clock and port budgets of one unit at 425 MHz
# -----------------------------------------------------------------------------

# Times are in picoseconds, the unit of the ASAP7 libraries. The budgets are
# those of syn/constraints.sdc, written with commands that both synthesis and
# the layout steps read.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_port   i_clk
set clock_period 2353

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

set io_max_share 0.30
set io_min_delay 20

set io_max_delay [expr {round($clock_period * $io_max_share)}]

set clock_input [get_ports $clock_port]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_input]

set_input_delay  -max $io_max_delay -clock core_clk $data_inputs
set_input_delay  -min $io_min_delay -clock core_clk $data_inputs
set_output_delay -max $io_max_delay -clock core_clk [all_outputs]
set_output_delay -min $io_min_delay -clock core_clk [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]
