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
  test-verilator-all coverage coverage-report elab model formal formal-full mutants mutants-prove mutants-draw fix-removals synth pnr gls clean

all: lint test elab

# The ring proofs, the mutant proofs and the top-level lists in Verilator
# start first and run beside the other checks, because the proofs each take
# minutes of one core and the product bench's optimized build is the longest
# single step. The top-level lists run at a lower priority, so that they take
# the cores that the other checks leave idle rather than slow them. Every step
# leaves its exit status in $(CI_DIR), and the test steps their counts, from
# which the last line counts each test and each other check.
CI_DIR = $(BUILD)/ci
CI_STEPS := lint elab formal tests:test-sim tests:test-verilator tests:test-verilator-top mutants mutants-prove coverage

ci:
	@rm -rf $(CI_DIR) $(COVERAGE_DATA); mkdir -p $(CI_DIR) $(BUILD)/formal
	@step() { name=$$1; shift; "$$@"; echo $$? > $(CI_DIR)/$$name.status; }; \
	step formal $(MAKE) --no-print-directory formal > $(CI_DIR)/formal.log 2>&1 & formal=$$!; \
	step mutants-prove $(MAKE) --no-print-directory mutants-prove > $(CI_DIR)/mutants-prove.log 2>&1 & prove=$$!; \
	step test-verilator-top nice -n 10 $(MAKE) --no-print-directory test-verilator-top \
	  SUMMARY=$(abspath $(CI_DIR))/test-verilator-top.summary > $(CI_DIR)/test-verilator-top.log 2>&1 & top=$$!; \
	for check in lint elab test-sim test-verilator mutants; do \
	  step $$check $(MAKE) --no-print-directory -k $$check SUMMARY=$(abspath $(CI_DIR))/$$check.summary; \
	done; \
	wait $$prove; cat $(CI_DIR)/mutants-prove.log; \
	wait $$top; cat $(CI_DIR)/test-verilator-top.log; \
	wait $$formal; grep -E "DONE|summary: (engine|successful|Elapsed clock)" $(CI_DIR)/formal.log; \
	grep -qx 0 $(CI_DIR)/formal.status 2>/dev/null || tail -n 40 $(CI_DIR)/formal.log; \
	step coverage $(MAKE) --no-print-directory coverage-report; \
	python3 dv/run_tests.py --closing $(CI_DIR) $(CI_STEPS)

ci-checks: lint elab test-sim test-verilator mutants mutants-prove

LINT_TARGETS := $(addprefix lint/,$(subst :,/,$(LINT_BUILDS)))

lint:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(LINT_TARGETS)

$(LINT_TARGETS): lint/%:
	@group=$(word 1,$(subst /, ,$*)); top=$(word 2,$(subst /, ,$*)); \
	echo "lint $$top (Verilator)"; \
	verilator --lint-only --quiet -Wall rtl/lint_waivers.vlt -F rtl/$$group.f --top-module $$top || exit 1; \
	echo "lint $$top (slang)"; \
	slang -q -Werror -F rtl/$$group.f --top $$top

# Test selection. CI runs every list except the tests of dv/outside_ci.list
# and the known failures. test-full runs every test in the simulator, the
# known failures with KNOWN_TIMEOUT, and test-known the known failures alone.
# TEST_TIMEOUT is wall-clock time, so it leaves room for a shared machine.
KNOWN_TIMEOUT ?= 600
TEST_TIMEOUT ?= 900
SIM_TESTS = SIM_RUN="$(SIM_RUN)" SIM_CACHE_OPTION="$(SIM_CACHE_OPTION)" \
  python3 dv/run_tests.py --backend sim --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(UNITS),--units $(UNITS)) \
  $(if $(SUMMARY),--summary $(SUMMARY))
VL_TESTS = python3 dv/run_tests.py --backend verilator --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  $(if $(UNITS),--units $(UNITS)) $(if $(SUMMARY),--summary $(SUMMARY))

# The Verilator runs of CI are coverage builds, each test leaving its data in
# $(COVERAGE_DATA). COVERAGE=0 builds without it.
COVERAGE ?= 1
COVERAGE_DATA = $(BUILD)/coverage/data
VL_COVERAGE = $(if $(filter 1,$(COVERAGE)),--coverage --coverage-dir $(COVERAGE_DATA))

# A compiler cache lets the Verilator builds share the objects of the
# Verilator runtime, which every bench compiles alike
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

test: test-sim test-verilator test-verilator-top

test-sim:
	$(SIM_TESTS) --build $(BUILD)/test --ci --skip-known

test-full:
	$(SIM_TESTS) --build $(BUILD)/test-full --known-timeout $(KNOWN_TIMEOUT)

test-known:
	$(SIM_TESTS) --build $(BUILD)/test-known --known-only --known-timeout $(KNOWN_TIMEOUT)

# The unit lists in Verilator, built with unoptimized C++ because their
# builds cost more than their runs
test-verilator:
	$(VL_TESTS) --build $(BUILD)/test --skip-units tb formal/cluster --ci --skip-known $(VL_COVERAGE)

# The CI selection of the top-level list and the cluster harness list in
# Verilator, with optimized C++
VL_CLUSTER_OPT ?= -O1
test-verilator-top:
	$(VL_TESTS) --build $(BUILD)/test-top --units tb formal/cluster --ci --skip-known --cxx-opt=$(VL_CLUSTER_OPT) \
	  $(VL_COVERAGE)

# The cluster harness list alone
test-verilator-cluster:
	$(VL_TESTS) --build $(BUILD)/test-top --units formal/cluster --ci --skip-known --cxx-opt=$(VL_CLUSTER_OPT) \
	  $(VL_COVERAGE)

test-verilator-all:
	$(VL_TESTS) --build $(BUILD)/test-full --cxx-opt=$(VL_CLUSTER_OPT) --known-timeout $(KNOWN_TIMEOUT)

# Lines, branches and cover points of CI's Verilator runs, merged and held
# against the target by dv/coverage.py. make ci gates the data of its own
# runs, and make coverage runs the same Verilator steps first.
coverage:
	@rm -rf $(COVERAGE_DATA); status=0; \
	$(MAKE) --no-print-directory test-verilator COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory test-verilator-top COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	python3 dv/coverage.py $(COVERAGE_DATA)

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
	cd dv/formal/ring && sby -f -j 2 --prefix $(abspath $(BUILD))/formal/ring ring.sby prove refuse cover block_bound block_reach

# The cluster tasks whose bounded runs finished, at the depths in cluster.sby,
# one at a time. Each model is compared with the RTL on one read before its
# search. Yosys needs a deep stack for these models.
CLUSTER_TASKS ?= reach full
formal-full: formal
	status=0; ulimit -s 1048576; \
	(cd dv/formal/cluster && sby -f --prefix $(abspath $(BUILD))/formal/cluster cluster.sby $(CLUSTER_TASKS)) || status=1; \
	$(SIM_RUN) -F dv/formal/cluster/trace.f --top lnc_cluster_trace_tb --seed 1 > $(BUILD)/formal/cluster_trace.log 2>&1 || status=1; \
	for task in $(CLUSTER_TASKS); do \
	  (cd dv/formal/cluster && python3 reach_points.py --trace $(abspath $(BUILD))/formal/cluster_trace.log \
	    $(abspath $(BUILD))/formal/cluster_$$task) || status=1; \
	done; \
	exit $$status

mutants:
	SIM_RUN="$(SIM_RUN)" SIM_BUILD="$(SIM_BUILD)" python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

mutants-prove:
	BUILD=$(BUILD) JOBS=$(JOBS) bash dv/mutants/prove.sh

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

# Layout of single units through the stock flow, from pnr/config.mk. Each unit
# runs in its own folder; the node, the largest, can be run alone with
# make pnr-node.
PNR_UNITS ?= ring_stop ring_master power regs io_bridge home node
PNR_CORES ?= 2
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
  UNIT=$(1) WORK_HOME=$(PNR_DIR)/$(1) NUM_CORES=$(PNR_CORES)

pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 pnr/table.py $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/table.rst || { cat $(PNR_DIR)/table.rst; exit 1; }
	@cat $(PNR_DIR)/table.rst

pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@date +%s > $(PNR_DIR)/$*/start
	$(call PNR_FLOW,$*) yosys YOSYS_EXE="$(call PNR_SYNTH_EXE,$(PNR_DIR)/$*/synth.v)" \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/synth.log; exit 1; }
	$(call PNR_FLOW,$*) SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/synth.v OPENROAD_EXE=$(PNR_EXE) finish \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(call PNR_FLOW,$*) OPENROAD_EXE=$(PNR_EXE) run RUN_SCRIPT=$(CURDIR)/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff \
	  > $(PNR_DIR)/$*/signoff.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/signoff.log; exit 1; }
	@date +%s > $(PNR_DIR)/$*/end

# Gate-level test: the cluster at the proof configuration is synthesized and
# its netlist runs the smoke test from unknown register values, with the
# kit's cell models and the macro models of syn/asap7
GLS_DIR = $(abspath $(BUILD))/gls
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gls:
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)
	$(call PNR_FLOW,cluster) WORK_HOME=$(GLS_DIR)/flow yosys YOSYS_EXE="$(call PNR_SYNTH_EXE,$(GLS_DIR)/lnc_cluster.v)" \
	  > $(GLS_DIR)/synth.log 2>&1 || { tail -n 30 $(GLS_DIR)/synth.log; exit 1; }
	$(SIM_RUN) -F syn/gls/gls.f $(GLS_DIR)/lnc_cluster.v $(GLS_CELLS) -nospecify --top tb_cluster --seed 1 +test=smoke \
	  > $(GLS_DIR)/smoke.log 2>&1 || { tail -n 30 $(GLS_DIR)/smoke.log; exit 1; }
	@grep "TEST PASSED" $(GLS_DIR)/smoke.log

# Equivalence of a routed unit with its RTL, after make pnr-<unit>. The
# stages of a second synthesis, whose netlist must match the first, serve
# as hints.
pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	$(call PNR_FLOW,$*) WORK_HOME=$(PNR_DIR)/$*/eq/flow yosys YOSYS_EXE="$(call PNR_REF_EXE,$(PNR_DIR)/$*/eq/in/ref.v)" \
	  > $(PNR_DIR)/$*/eq/ref.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	$(call PNR_FLOW,$*) WORK_HOME=$(PNR_DIR)/$*/eq/flow_stages $(call PNR_STAGES_VARS,$(PNR_DIR)/$*/eq/in/st) yosys \
	  YOSYS_EXE="$(call PNR_SYNTH_EXE,$(PNR_DIR)/$*/eq/synth.v)" > $(PNR_DIR)/$*/eq/stages.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/eq/stages.log; exit 1; }
	cmp $(PNR_DIR)/$*/eq/synth.v $(PNR_DIR)/$*/synth.v
	cp $(PNR_DIR)/$*/results/asap7/lnc_$*/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	top=$$($(call PNR_FLOW,$*) print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p'); \
	  $(call EQ_JOB,$$top) > $(PNR_DIR)/$*/eq/job.yaml
	cd $(PNR_DIR)/$*/eq && $(EQ_CMD) > run.log 2>&1 || { tail -n 5 run.log; exit 1; }
	@tail -n 1 $(PNR_DIR)/$*/eq/run.log

clean:
	rm -rf $(BUILD)
