# -----------------------------------------------------------------------------
# constraints.sdc
# Layout clock and port budgets of one unit at 425 MHz
# -----------------------------------------------------------------------------

# Times are in picoseconds, the unit of the ASAP7 libraries. The budgets are
# those of syn/constraints.sdc, written with commands that both synthesis and
# the layout steps read.

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

set clock_port   i_clk
set clock_period 2353

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# In the core the registers on the far side of every port are clocked by the
# same balanced tree as the registers of this unit. The ports are therefore
# timed against a virtual clock of the same period whose source latency is the
# insertion delay of the unit's own tree, so that the port delays start where
# the neighbouring registers are clocked and not at the ideal clock edge.
create_clock -name port_clk -period $clock_period

# Estimated insertion delay of a unit's tree at the slow corner. The layout
# flow replaces it by the arrival of the built tree at the unit's registers
# (syn/README.rst, section 6.2), so it only matters before the tree exists.
set tree_latency 150

# Source latency of the port clock, kept after the tree is built because a
# virtual clock has no network of its own
set_clock_latency -source $tree_latency [get_clocks port_clk]

# Ideal network latency of the core clock, the same estimate, so that ports and
# registers stay aligned until the tree replaces it with the propagated one
set_clock_latency $tree_latency [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

set io_max_share 0.30
set io_min_delay 20

set io_max_delay [expr {round($clock_period * $io_max_share)}]

set clock_input [get_ports $clock_port]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_input]

# Logic of the driving unit, 30 % of the period, after its register's clock
set_input_delay -max $io_max_delay -clock port_clk $data_inputs

# Shortest path from the driving register, its clock to output included
set_input_delay -min $io_min_delay -clock port_clk $data_inputs

# Logic of the receiving unit, 30 % of the period, before its register's clock
set_output_delay -max $io_max_delay -clock port_clk [all_outputs]

# Shortest path to the receiving register, less its hold time
set_output_delay -min $io_min_delay -clock port_clk [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]
