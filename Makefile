# Semnan LLC: lint, elaboration check, tests and protocol models

SHELL := /bin/bash
BUILD ?= build
TOP := smn_llc_top
FILELIST := rtl/smn_llc.f
MACROS   := rtl/common/macros/macros.f

BUILD_FULL    := -GNUM_SLICES=16 -GSETS=2048 -GTRACKERS=48
BUILD_REDUCED := -GNUM_SLICES=4 -GSETS=256 -GTRACKERS=48
BUILDS        := FULL REDUCED

include tools/flow.mk
include syn/synth.mk

.PHONY: all ci ci-full-size test-full-size test-ci test-x perf-seeds release lint elab test coverage coverage-model formal model mutants \
  assertion-bugs synth soak clean

all: lint elab test

# What CI runs. Every stage is one make -jN, with N the cores this process may
# use (nproc follows taskset), and the runners share make's jobserver, so the
# simulations, proofs and compiles of a stage together never run more than N
# jobs and every wall-clock limit holds on 2 cores as on 8.
#
# The coverage model goes first, beside the short lints and the elaboration
# check only, because every coverage test waits for it. The second stage runs
# everything else: every reduced-build test once on the model from a random
# two-state start, the tests of dv/x_start.txt from X in the simulator with the
# unit testbenches and the model's unit tests, the proofs and the mutants.
#
# The full-build Verilator lint (about 5 GB) and the three full-size tests (up to
# 14 GB each, one after the other) join the second stage on up to 3 cores, where
# at most three jobs run at once and the peak stays near 21 GB. On more cores
# they wait for a third stage of their own, because beside the simulations of a
# wider stage they ran the machine out of memory. A failed stage still lets the
# next one run.
CORES := $(shell nproc 2>/dev/null || echo 2)
HEAVY_STAGE := $(shell [ $(CORES) -gt 3 ] && echo separate)
CI_HEAVY := $(if $(HEAVY_STAGE),,test-full-size lint-verilator-FULL)
CI_FLAGS := TEST_JOBS=$(CORES) JOBS=$(CORES) FORMAL_JOBS=$(CORES) MUTANT_JOBS=$(CORES)

ci:
	@status=0; \
	$(MAKE) -j$(CORES) --keep-going coverage-model lint-verilator-REDUCED lint-slang-FULL \
	  lint-slang-REDUCED elab $(CI_FLAGS) || status=1; \
	$(MAKE) -j$(CORES) --keep-going $(CI_HEAVY) formal coverage test-ci mutants \
	  $(CI_FLAGS) COVERAGE_FLAGS=--no-build || status=1; \
	$(if $(HEAVY_STAGE),$(MAKE) ci-full-size || status=1;) \
	exit $$status

ci-full-size:
	$(MAKE) -j2 --keep-going lint-verilator-FULL test-full-size

test-full-size:
	SMN_SIM_CACHE=$(abspath $(BUILD))/simcache python3 dv/run.py -j 1 --start x \
	  --build $(BUILD)/dv-full full

test-ci:
	SMN_SIM_CACHE=$(abspath $(BUILD))/simcache python3 dv/run.py -j $(TEST_JOBS) --start x \
	  --build $(BUILD)/dv --units model x

# Outside CI, and a release must pass it: every top-level test from X
test-x:
	SMN_SIM_CACHE=$(abspath $(BUILD))/simcache python3 dv/run.py -j $(TEST_JOBS) --start x \
	  --build $(BUILD)/dv-x top

release:
	$(MAKE) ci
	$(MAKE) test-x
	$(MAKE) perf-seeds

# Outside CI, and a release must pass it: the reduced-build hit throughput case
# on seeds 1 to 8, one simulation per seed from X (CI runs seeds 1 and 6). Each
# simulation takes up to 3.6 GB while it compiles, so at most three run at once.
HIT_SEEDS_ALL ?= 1 2 3 4 5 6 7 8
HIT_SEED_JOBS ?= 3

perf-seeds:
	@mkdir -p $(BUILD)/perf-seeds
	@echo $(HIT_SEEDS_ALL) | tr ' ' '\n' | xargs -P $(HIT_SEED_JOBS) -I{} sh -c 'SMN_HIT_SEEDS={} \
	  SMN_SIM_CACHE=$(abspath $(BUILD))/simcache python3 dv/run.py test_performance.test_hit_throughput_seeds \
	  -j 1 --start x --build $(BUILD)/perf-seeds/seed{} > $(BUILD)/perf-seeds/seed{}.txt 2>&1; \
	  echo "seed {}: $$(grep -h "hit throughput, seed" $(BUILD)/perf-seeds/seed{}.txt | head -n 1)"'
	@failed=0; for seed in $(HIT_SEEDS_ALL); do \
	  grep -q "^1 passed, 0 failed" $(BUILD)/perf-seeds/seed$$seed.txt || failed=$$((failed + 1)); done; \
	  echo "$$failed of $(words $(HIT_SEEDS_ALL)) seeds failed"; test $$failed -eq 0

lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "verilator lint, $* build"
	verilator --lint-only -Wall --timing rtl/lint/waivers.vlt -f $(FILELIST) -f $(MACROS) --top-module $(TOP) $(BUILD_$*)

lint-slang-%:
	@echo "slang lint, $* build"
	slang -Werror -f $(FILELIST) -f $(MACROS) --top $(TOP) $(BUILD_$*) -q

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "elaboration check, $* build"
	$(ELAB_CHECK) $(BUILD_$*) $(addprefix --ours ,$(shell cat $(MACROS))) -f $(FILELIST)

# Every top-level test from X, with the unit testbenches and the model's unit
# tests. START=random or START=both takes the random start into the simulator.
START ?= x
TEST_JOBS ?= $(CORES)

test:
	SMN_SIM_CACHE=$(abspath $(BUILD))/simcache python3 dv/run.py -j $(TEST_JOBS) --start $(START) \
	  --build $(BUILD)/dv --units all

coverage:
	python3 dv/coverage/run_coverage.py --build $(BUILD) $(if $(JOBS),-j $(JOBS)) $(COVERAGE_FLAGS)

coverage-model:
	python3 dv/coverage/run_coverage.py --build $(BUILD) $(if $(JOBS),-j $(JOBS)) --model-only

# The random soak test on SOAK_SEEDS seeds from SOAK_FIRST_SEED, SOAK_JOBS at once, each
# SOAK_LENGTH requests per core long, outside CI. Fails if any seed fails.
SOAK_SEEDS ?= 8
SOAK_FIRST_SEED ?= 1
SOAK_JOBS ?= 2
SOAK_LENGTH ?= 60

soak:
	@mkdir -p $(BUILD)/soak
	@seq $(SOAK_FIRST_SEED) $$(($(SOAK_FIRST_SEED) + $(SOAK_SEEDS) - 1)) | xargs -P $(SOAK_JOBS) -I{} \
	  sh -c 'SMN_SEED={} SMN_SOAK_LENGTH=$(SOAK_LENGTH) SMN_SIM_CACHE=$(abspath $(BUILD))/simcache \
	    python3 dv/run.py test_soak.test_soak -j 1 --start $(START) --build $(BUILD)/soak/seed{} \
	    > $(BUILD)/soak/seed{}.txt 2>&1; echo "seed {}: $$(tail -n 1 $(BUILD)/soak/seed{}.txt)"'
	@failed=0; for seed in $$(seq $(SOAK_FIRST_SEED) $$(($(SOAK_FIRST_SEED) + $(SOAK_SEEDS) - 1))); do \
	  grep -q "^1 passed, 0 failed" $(BUILD)/soak/seed$$seed.txt || failed=$$((failed + 1)); done; \
	  echo "$$failed of $(SOAK_SEEDS) seeds failed"; test $$failed -eq 0

# SymbiYosys proofs of small units; every task must pass
FORMAL_JOBS ?= $(CORES)

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) formal/run.sh $(BUILD)

MUTANT_JOBS ?= $(CORES)

mutants:
	python3 dv/mutants/run.py -j $(MUTANT_JOBS) $(MUTANTS)

# Planted bugs that must make the named checker assertions fire, outside CI
assertion-bugs:
	python3 dv/mutants/assertions.py $(ASSERTIONS)

model:
	@mkdir -p $(BUILD)/model
	@set -e; for m in smn_messages smn_pipeline; do \
	  echo "model $$m"; \
	  rumur --threads 2 --output $(BUILD)/model/$$m.c model/$$m.m; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$m; \
	done

# Synthesis and slow-corner timing of each block and of the whole LLC, then
# the figures; fails on a failed step, a missing report or a missed clock
SYN_THREADS ?= 2

synth: $(addprefix synth-,$(SYN_BLOCKS))
	$(SYNTH_SUMMARY) --period $(SYN_PERIOD) --out $(BUILD)/synth/summary.txt \
	  --boxes llc:slice:16 $(addprefix --internal-target ,$(SYN_INTERNAL_TARGETS)) \
	  $(foreach block,$(SYN_BLOCKS),--top $(block)=$(SYN_TOP_$(block))) \
	  $(addprefix $(BUILD)/synth/,$(SYN_BLOCKS))

# The whole LLC reads the slice through a timing model written from the port
# times of the slice run of the same make synth
synth-llc: synth-slice-model

synth-slice-model: synth-slice
	$(BLOCK_MODEL) --cell smn_slice --period $(SYN_PERIOD) --log $(BUILD)/synth/slice/synth.log \
	  --ports $(BUILD)/synth/slice/ports.txt --margin $(SYN_PORT_MARGIN) \
	  --wire $(SYN_WIRE) --wire-ports '$(call SYN_INNER_PORTS,slice)' \
	  --out $(BUILD)/synth/slice/smn_slice.lib --table $(BUILD)/synth/slice/model_ports.txt

synth-%:
	@echo "synthesis, $* block"
	@mkdir -p $(BUILD)/synth/$*
	@SYN_TOP='$(SYN_TOP_$*)' SYN_PARAMS='$(SYN_PARAMS_$*)' SYN_UNITS='$(SYN_UNITS_$*)' \
	  SYN_INNER_PORTS='$(call SYN_INNER_PORTS,$*)' SYN_REGISTERED_PORTS='$(SYN_REGISTERED_PORTS_$*)' \
	  SYN_LOGIC_PORTS='$(SYN_LOGIC_PORTS_$*)' SYN_TIED_PORTS='$(SYN_TIED_PORTS_$*)' \
	  SYN_WIRE=$(SYN_WIRE) SYN_REGISTER_OUT=$(SYN_REGISTER_OUT) SYN_REGISTER_IN=$(SYN_REGISTER_IN) \
	  SYN_PORT_LOAD=$(SYN_PORT_LOAD) SYN_PORT_SLEW=$(SYN_PORT_SLEW) \
	  SYN_KEEP='$(SYN_KEEP_$*)' SYN_CROSSINGS='$(SYN_CROSSINGS_$*)' \
	  SYN_SETUP_MARGIN='$(SYN_SETUP_MARGIN_$*)' SYN_FIGURES='$(SYNTH_FIGURES_$*)' \
	  SYN_BOXES='$(SYN_BOXES_$*)' SYN_MODELS='$(SYN_MODELS_$*)' \
	  SYN_LIBS='$(SYN_LIBS)' SYN_SDC=$(SYN_SDC) SYN_FILELIST=$(FILELIST) \
	  SYN_REPORTS=$(BUILD)/synth/$* SYN_CACHE=$(BUILD)/synth/cache SYN_THREADS=$(SYN_THREADS) \
	  $(SYNTH_BLOCK) > $(BUILD)/synth/$*/synth.log 2>&1; status=$$?; \
	  echo "exit $$status" >> $(BUILD)/synth/$*/synth.log; \
	  if [ $$status -ne 0 ]; then tail -n 20 $(BUILD)/synth/$*/synth.log; exit 1; fi

# Layout of each block, then the gate-level runs of the reduced top and the
# figures. Blocks run one after another because each layout is heavy; a
# failed block does not stop the others, but fails the target. Not in CI.
include syn/pnr/blocks.mk
include tools/pnr.mk

.PHONY: pnr pnr-gates

pnr:
	@status=0; \
	for block in $(PNR_BLOCKS); do $(MAKE) --no-print-directory pnr-$$block || status=1; done; \
	$(MAKE) --no-print-directory pnr-gates || status=1; \
	python3 syn/pnr/check_layout.py --out $(BUILD)/pnr/summary.txt --gates $(BUILD)/pnr/gates \
	  $(addprefix $(BUILD)/pnr/,$(PNR_BLOCKS)) || status=1; \
	exit $$status

pnr-%:
	@echo "layout, $* block"
	@PNR_BLOCK=$* PNR_TOP='$(PNR_TOP_$*)' PNR_PARAMS='$(PNR_PARAMS_$*)' \
	  PNR_OUT=$(BUILD)/pnr/$* PNR_CONFIG_DIR=$(PNR_CONFIG_DIR) PNR_CORES=$(PNR_CORES) \
	  PNR_CELL_LIBS='$(PNR_CELL_LIBS)' PNR_MACRO_LIBS='$(PNR_MACRO_LIBS)' \
	  PNR_DONT_USE='$(PNR_DONT_USE)' $(PNR_BLOCK_RUN)

# The worst paths between registers of a block laid out before, one per end
# register, at WC on the extracted wires
pnr-paths-%:
	@PNR_BLOCK=$* PNR_OUT=$(BUILD)/pnr/$* PNR_CONFIG_DIR=$(PNR_CONFIG_DIR) PNR_CORES=$(PNR_CORES) \
	  $(PNR_PATHS_RUN)

pnr-gates:
	@echo "gate-level runs of the reduced top"
	@PNR_OUT=$(BUILD)/pnr/gates PNR_CORES=$(PNR_CORES) PNR_GATES_PARAMS='$(PNR_GATES_PARAMS)' \
	  PNR_GATES_SDC=$(PNR_GATES_SDC) PNR_GATES_TEST=$(PNR_GATES_TEST) \
	  PNR_CELL_LIBS='$(PNR_CELL_LIBS)' PNR_MACRO_LIBS='$(PNR_MACRO_LIBS)' \
	  PNR_DONT_USE='$(PNR_DONT_USE)' PNR_CELL_MODELS='$(PNR_CELL_MODELS)' $(PNR_GATES_RUN)

clean:
	rm -rf $(BUILD)
