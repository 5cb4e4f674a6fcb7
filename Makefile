# Lancelet-CRI build and check targets

include tools/tools.mk

JOBS ?= $(shell nproc)
BUILD ?= build
UNITS ?=
.DEFAULT_GOAL := all

# Each line of rtl/lint.list is "group top": the file list rtl/<group>.f and a top module
# A third word "lint-only" keeps a build out of the elaboration check
LINT_BUILDS := $(shell sed -e 's/\#.*//' rtl/lint.list | awk 'NF >= 2 {print $$1 ":" $$2}')
ELAB_BUILDS := $(shell sed -e 's/\#.*//' rtl/lint.list | awk 'NF == 2 {print $$1 ":" $$2}')

tool-check:
	@for tool in $(TOOL_COMMANDS); do command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; done

.PHONY: tool-check all ci lint test test-sim test-verilator test-verilator-all elab model formal formal-full mutants mutants-prove mutants-draw synth clean

all: lint test elab

ci: lint elab test formal mutants

lint:
	@set -e; for build in $(LINT_BUILDS); do \
	  group=$${build%%:*}; top=$${build##*:}; \
	  echo "lint $$top (Verilator)"; \
	  verilator --lint-only --quiet -Wall rtl/lint_waivers.vlt -F rtl/$$group.f --top-module $$top; \
	  echo "lint $$top (slang)"; \
	  slang -q -Werror -F rtl/$$group.f --top $$top; \
	done

test: test-sim test-verilator

test-sim:
	SIM_RUN="$(SIM_RUN)" python3 dv/run_tests.py --backend sim --jobs $(JOBS) --build $(BUILD)/test $(if $(UNITS),--units $(UNITS))

# The optimized Verilator build of a cluster bench takes 13 minutes or more,
# so CI runs the top-level list in the simulator only and test-verilator-all
# adds the Verilator runs
test-verilator:
	python3 dv/run_tests.py --backend verilator --jobs $(JOBS) --build $(BUILD)/test --skip-units tb formal/cluster $(if $(UNITS),--units $(UNITS))

test-verilator-all:
	python3 dv/run_tests.py --backend verilator --jobs $(JOBS) --build $(BUILD)/test $(if $(UNITS),--units $(UNITS))

elab:
	@set -e; mkdir -p $(BUILD)/elab; for build in $(ELAB_BUILDS); do \
	  group=$${build%%:*}; top=$${build##*:}; \
	  echo "elab $$top"; \
	  $(call ELAB_CMD,$$top,rtl/$$group.f) > $(BUILD)/elab/$$top.log 2>&1 || { cat $(BUILD)/elab/$$top.log; exit 1; }; \
	done

model:
	@set -e; mkdir -p $(BUILD)/model; for file in dv/murphi/*.m; do \
	  name=$$(basename $$file .m); \
	  flags=$$(sed -n 's/^-- rumur-flags: //p' $$file); \
	  runflags=$$(sed -n 's/^-- run-flags: //p' $$file); \
	  echo "model $$name"; \
	  rumur $$flags $$file --output $(BUILD)/model/$$name.c; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$name $$runflags; \
	done

formal:
	mkdir -p $(BUILD)/formal
	cd dv/formal/ring && sby -f --prefix $(abspath $(BUILD))/formal/ring ring.sby

# The cluster proofs take far longer than CI's budget; two tasks run at a time
formal-full: formal
	cd dv/formal/cluster && sby -f -j 2 --prefix $(abspath $(BUILD))/formal/cluster cluster.sby

mutants:
	SIM_RUN="$(SIM_RUN)" SIM_BUILD="$(SIM_BUILD)" python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

mutants-prove:
	BUILD=$(BUILD) bash dv/mutants/prove.sh

mutants-draw:
	bash dv/mutants/draw.sh $(UNITS)

# Full-size cluster at the slow corner, with the per-unit table in $(BUILD)/synth/table.rst
SYNTH_DIR = $(BUILD)/synth
synth:
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	$(call SYNTH_CMD,lnc_cluster,syn/asap7.f,syn/lnc.sdc,$(SYNTH_DIR),syn/units.tsv) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }
	$(call SYNTH_PORT_CHECK,lnc_cluster,$(SYNTH_DIR)/lnc_cluster.v,syn/lnc.sdc,$(SYNTH_DIR)) > $(SYNTH_DIR)/ports.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/ports.log; exit 1; }
	$(call SYNTH_TABLE,$(SYNTH_DIR),syn/units.tsv) > $(SYNTH_DIR)/table.rst
	@cat $(SYNTH_DIR)/table.rst

clean:
	rm -rf $(BUILD)
