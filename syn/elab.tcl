# Elaboration checks of the whole design
yosys read_slang -D SYNTHESIS --top nd_rach_top -f rtl/nd_rach.f
yosys hierarchy -check -top nd_rach_top
yosys proc
yosys flatten
yosys opt_clean

# Fail on latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
# Fail on loops, undriven and multiply driven nets
yosys check -assert -noinit -nolatches
