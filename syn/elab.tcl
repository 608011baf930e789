# Elaboration check of the release build

yosys read_slang -f rtl/tcb_release.f --top tcb_iocb
yosys hierarchy -check -top tcb_iocb
yosys proc
yosys flatten
yosys opt_clean

# Fail on latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
