# Tool commands for the make targets; everything that names a commercial-style tool of this team lives here

SIM_SCRIPT    := tools/sim.sh
COCOTB_SCRIPT := tools/cocotb_sim.sh

# Elaboration check: no latch, no combinational loop, no undriven or multiply driven net
ELAB_CHECK = gatesyn lint --rules chip --no-latches --top smn_llc_top

tool-versions:
	@gatesyn --version
	@poppy --version 2>&1 | head -n 1
	@laypnr -version 2>&1 | head -n 1 || true
	@eqcheck --version 2>&1 | head -n 1 || true

# Synthesis of one block (settings in syn/synth.mk) and the figures of all blocks
SYNTH_BLOCK   = gatesyn tools/synth.tcl
SYNTH_SUMMARY = python3 tools/synth_summary.py
BLOCK_MODEL   = python3 tools/block_model.py

# The whole LLC reads each slice through a model whose pin times already hold
# the route between the blocks, so that run turns off the estimate's figure
# reach. It starts a signal that is read across a large die up to about
# 150 ps late, which would count the route twice, and its share at the slice
# pins follows the router's area rather than any wire. The block runs keep it.
SYNTH_FIGURES_llc := reach 0
