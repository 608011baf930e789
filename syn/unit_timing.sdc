# Unit timing constraints

# Units follow the ASAP7 Liberty (ps, fF)
set clock_period 2220
set io_fraction 0.30
set io_delay [expr {$io_fraction * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# Give each neighbouring unit 30% of the period on its side of a boundary
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Leave reset untimed because it has no buffer tree before placement
set_input_delay $io_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# APB holds PADDR, PSEL and PWRITE from the setup phase, and the master takes
# PRDATA at the end of the access phase, so a read has two cycles
set apb_request [get_ports -quiet {s_apb_paddr* s_apb_psel s_apb_pwrite}]
set apb_read_data [get_ports -quiet {s_apb_prdata*}]
if {[llength $apb_request] > 0 && [llength $apb_read_data] > 0} {
  set_multicycle_path 2 -setup -from $apb_request -to $apb_read_data
  set_multicycle_path 1 -hold -from $apb_request -to $apb_read_data
}
