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

.PHONY: tool-check all ci ci-checks lint test test-sim test-full test-known test-verilator test-verilator-cluster test-verilator-top \
  test-verilator-all coverage elab model formal formal-full mutants mutants-prove mutants-draw fix-removals synth clean

all: lint test elab

# The ring proofs and the cluster harness in Verilator run beside the other
# checks from the start, because the proofs' longest task takes about four
# minutes of one core and the harness's optimized build is the longest
# single step. The harness runs at a lower priority, so that it takes the
# cores that the other checks leave idle rather than slow them.
ci:
	@mkdir -p $(BUILD)/formal $(BUILD)/test-top
	@$(MAKE) --no-print-directory formal > $(BUILD)/formal/ci.log 2>&1 & formal=$$!; \
	nice -n 10 $(MAKE) --no-print-directory test-verilator-cluster > $(BUILD)/test-top/ci.log 2>&1 & top=$$!; \
	status=0; \
	$(MAKE) --no-print-directory -k ci-checks || status=1; \
	wait $$top || status=1; \
	cat $(BUILD)/test-top/ci.log; \
	wait $$formal || status=1; \
	grep -E "DONE|summary: (engine|successful|Elapsed clock)" $(BUILD)/formal/ci.log || true; \
	if [ $$status -ne 0 ]; then tail -n 40 $(BUILD)/formal/ci.log; fi; \
	exit $$status

ci-checks: lint elab test-sim test-verilator mutants

LINT_TARGETS := $(addprefix lint/,$(subst :,/,$(LINT_BUILDS)))

lint:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(LINT_TARGETS)

$(LINT_TARGETS): lint/%:
	@group=$(word 1,$(subst /, ,$*)); top=$(word 2,$(subst /, ,$*)); \
	echo "lint $$top (Verilator)"; \
	verilator --lint-only --quiet -Wall rtl/lint_waivers.vlt -F rtl/$$group.f --top-module $$top; \
	echo "lint $$top (slang)"; \
	slang -q -Werror -F rtl/$$group.f --top $$top

# Test selection. CI runs every list except the tests of dv/outside_ci.list
# and the known failures. test-full runs every test in the simulator, the
# known failures with KNOWN_TIMEOUT, and test-known the known failures alone.
# TEST_TIMEOUT is wall-clock time, so it leaves room for a shared machine.
KNOWN_TIMEOUT ?= 600
TEST_TIMEOUT ?= 900
SIM_TESTS = SIM_RUN="$(SIM_RUN)" SIM_CACHE_OPTION="$(SIM_CACHE_OPTION)" \
  python3 dv/run_tests.py --backend sim --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(UNITS),--units $(UNITS))
VL_TESTS = python3 dv/run_tests.py --backend verilator --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  $(if $(UNITS),--units $(UNITS))

# A compiler cache lets the Verilator builds share the objects of the
# Verilator runtime, which every bench compiles alike
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

test: test-sim test-verilator test-verilator-cluster

test-sim:
	$(SIM_TESTS) --build $(BUILD)/test --ci --skip-known

test-full:
	$(SIM_TESTS) --build $(BUILD)/test-full --known-timeout $(KNOWN_TIMEOUT)

test-known:
	$(SIM_TESTS) --build $(BUILD)/test-known --known-only --known-timeout $(KNOWN_TIMEOUT)

# The unit lists in Verilator, built with unoptimized C++ because their
# builds cost more than their runs
test-verilator:
	$(VL_TESTS) --build $(BUILD)/test --skip-units tb formal/cluster --ci --skip-known

# The CI selection of the top-level list and the cluster harness list in
# Verilator, with optimized C++
VL_CLUSTER_OPT ?= -O1
test-verilator-top:
	$(VL_TESTS) --build $(BUILD)/test-top --units tb formal/cluster --ci --skip-known --cxx-opt=$(VL_CLUSTER_OPT)

# The CI subset: the cluster harness list alone, because the product-size
# top-level bench's optimized build takes CI past its ten minutes
test-verilator-cluster:
	$(VL_TESTS) --build $(BUILD)/test-top --units formal/cluster --ci --skip-known --cxx-opt=$(VL_CLUSTER_OPT)

test-verilator-all:
	$(VL_TESTS) --build $(BUILD)/test-full --cxx-opt=$(VL_CLUSTER_OPT) --known-timeout $(KNOWN_TIMEOUT)

# Line, branch and cover-point counts of every unit list and the CI
# selection of the top-level list, merged into one report
coverage:
	@rm -rf $(BUILD)/coverage/coverage; status=0; \
	$(VL_TESTS) --build $(BUILD)/coverage --coverage --skip-known --skip-units tb formal/cluster || status=1; \
	$(VL_TESTS) --build $(BUILD)/coverage --coverage --skip-known --ci --units tb formal/cluster \
	  --cxx-opt=$(VL_CLUSTER_OPT) || status=1; \
	python3 dv/coverage.py $(BUILD)/coverage/coverage || status=1; \
	exit $$status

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

# CI runs the ring proofs that fit its budget, two tasks at a time
formal:
	mkdir -p $(BUILD)/formal
	cd dv/formal/ring && sby -f -j 2 --prefix $(abspath $(BUILD))/formal/ring ring.sby prove refuse cover

# The block grant bound and the cluster proofs take far longer than CI's
# budget; two tasks run at a time
formal-full: formal
	status=0; \
	(cd dv/formal/ring && sby -f -j 2 --prefix $(abspath $(BUILD))/formal/ring ring.sby block_bound block_reach) || status=1; \
	(cd dv/formal/cluster && sby -f -j 2 --prefix $(abspath $(BUILD))/formal/cluster cluster.sby) || status=1; \
	(cd dv/formal/cluster && python3 reach_points.py $(abspath $(BUILD))/formal/cluster_reach) || status=1; \
	exit $$status

mutants:
	SIM_RUN="$(SIM_RUN)" SIM_BUILD="$(SIM_BUILD)" python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

mutants-prove:
	BUILD=$(BUILD) bash dv/mutants/prove.sh

mutants-draw:
	bash dv/mutants/draw.sh $(UNITS)

# Each fix of the design review taken out of a copy of the RTL, with its
# covering test run on the copy. About 13 minutes of cluster runs with two
# jobs, so not in CI.
fix-removals:
	SIM_RUN="$(SIM_RUN)" SIM_BUILD="$(SIM_BUILD)" python3 dv/mutants/run_mutants.py --table dv/review/fix_removals.tsv --build $(BUILD)/fix_removals --jobs $(JOBS) --timeout 1200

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
