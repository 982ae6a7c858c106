# Wire values for placement and global routing, M8 and M9 included

source $::env(PLATFORM_DIR)/setRC.tcl

# The platform gives no estimate for M8 and M9, which the slice routes on.
# The resistance is that of the extraction rules. For the capacitance we
# take the platform's M7 figure, since the wider pitch above keeps it close.
set_layer_rc -layer M8 -resistance 8.44656E-03 -capacitance 1.47030E-01
set_layer_rc -layer M9 -resistance 8.89465E-03 -capacitance 1.47030E-01
