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

.PHONY: all ci lint elab test coverage model mutants clean

all: lint elab test

# What CI runs: the checks side by side, then the tests, then the mutants of
# the units whose own tests pass
ci:
	$(MAKE) -j4 lint elab
	$(MAKE) test
	$(MAKE) mutants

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

test:
	SMN_SIM_CACHE=$(abspath $(BUILD))/simcache python3 dv/run.py --build $(BUILD)/dv --units all

coverage:
	python3 dv/coverage/run_coverage.py --build $(BUILD)

mutants:
	python3 dv/mutants/run.py $(MUTANTS)

model:
	@mkdir -p $(BUILD)/model
	@set -e; for m in smn_messages smn_pipeline; do \
	  echo "model $$m"; \
	  rumur --output $(BUILD)/model/$$m.c model/$$m.m; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$m; \
	done

clean:
	rm -rf $(BUILD)
