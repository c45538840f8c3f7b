# ============================================================================
# aks_ecmp.sdc
# Timing constraints of the ECMP resolver
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# ASAP7 libraries time in picoseconds
set clock_port   clk_i
set clock_period 3125

create_clock -name clk -period $clock_period [get_ports $clock_port]

# ----------------------------------------------------------------------------
# Data ports
# ----------------------------------------------------------------------------
# Inputs land in registers close to the ports and outputs leave from
# registers or short paths, so most of the cycle is left to the neighbour
set port_delay_max [expr {0.20 * $clock_period}]
set port_delay_min [expr {0.02 * $clock_period}]
set port_load      2.0

set data_inputs [all_inputs]
foreach name [list $clock_port rst_ni] {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports $name]]
}

set_input_delay  -max $port_delay_max -clock clk $data_inputs
set_input_delay  -min $port_delay_min -clock clk $data_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# rst_ni only clears the reset synchronizer, whose output is timed as data
set_false_path -from [get_ports rst_ni]
