# Layout, equivalence and gate-level commands of make pnr; settings in syn/pnr/blocks.mk

# One block: gatesyn, the stock flow on laypnr, corner timing, eqcheck
PNR_BLOCK_RUN = tools/pnr_block.sh

# The reduced top: gatesyn, then the reset check and one test in Poppy
PNR_GATES_RUN = tools/gate_sim.sh

# Worst paths between registers of a finished layout
PNR_PATHS_RUN = tools/pnr_paths.sh
