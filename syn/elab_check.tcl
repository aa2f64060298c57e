# Elaboration checks

yosys hierarchy -check -top eqr_top
yosys proc
yosys flatten
yosys opt_clean

# Reject latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Reject loops, undriven and multiply driven nets
yosys check -assert -noinit
puts "elab: no latch, loop, undriven or multiply driven net"
