# Slice synthesis for layout: room between registers

# make synth keeps 250 ps of setup margin between the slice's registers
# (SYN_SETUP_MARGIN_slice in syn/synth.mk), and so does the layout's own
# synthesis. Here the ports are timed on clk itself, so a clock uncertainty
# would tighten their budgets too. The margin is therefore a tighter bound
# on the paths from register to register alone. Layout and signoff read
# only constraint.sdc and time these paths at the full period.
set margin 250
set_max_delay [expr {[get_property [get_clocks clk] period] - $margin}] \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]
