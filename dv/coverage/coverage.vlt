`verilator_config
// Count lines and branches of the RTL only, and keep the cover points of the checkers
coverage_off -file "*dv/unit/*"
coverage_off -file "*rtl/checkers/*"
coverage_off -file "*rtl/sim/*"
