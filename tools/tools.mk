# Commands of the team's proprietary tools, kept apart from the rest of the build

# Simulator: four-state, assertions on, exits non-zero on $error or a failed assertion
SIM_RUN := poppy sim

# Folder where the simulator keeps a compiled bench, so that the tests of one
# bench compile it once. It checks the sources itself, so a stale folder only
# costs a compile.
SIM_CACHE_OPTION := --cache

# Elaboration check: no unintended latch, combinational loop, undriven or multiply driven net.
# The clock gate wrapper holds the only intended latch, so it is read as a black box.
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches --blackbox lnc_clock_gate -F $(2)

# Build check without a run, used to tell a mutant that does not build from one that is killed
SIM_BUILD := poppy sim --lint-only

# The proprietary tools the checks call
TOOL_COMMANDS := poppy gatesyn

# Synthesis of one top at the ASAP7 slow corner, with per-unit reports in the output folder:
# $(call SYNTH_CMD,top,filelist,sdc,out_dir,unit_map)
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS ?= 4
SYNTH_CMD = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) $(SYNTH_PLATFORM) $(5)

# Port constraint check of the synthesized netlist: $(call SYNTH_PORT_CHECK,top,netlist,sdc,out_dir)
SYNTH_PORT_CHECK = PORT_CHECK_TOP=$(1) PORT_CHECK_NETLIST=$(2) PORT_CHECK_SDC=$(3) PORT_CHECK_OUT=$(4) \
  PORT_CHECK_PLATFORM=$(SYNTH_PLATFORM) laypnr -exit tools/port_check.tcl

# Per-unit table from the reports of one synthesis folder: $(call SYNTH_TABLE,out_dir,unit_map)
SYNTH_TABLE = python3 tools/synth_table.py $(1)/units.txt $(1)/cells.txt $(2)

# Layout of one unit in the stock flow: the flow's synthesis step runs
# gatesyn on the flow's variables and writes the netlist named by the
# argument, and the later stages run on laypnr
PNR_SYNTH_EXE = gatesyn --orfs -o $(1)
PNR_EXE ?= $(shell command -v laypnr)

# Equivalence of a routed unit with its RTL. The reference is written by the
# flow's yosys target with PNR_REF_EXE, and a second synthesis with
# PNR_STAGES_VARS keeps its stages as hints; EQ_JOB writes the job for a
# top with the layout's core count as eqcheck's threads, and EQ_CMD runs it
# in the folder above the inputs. Only exit 0 is a pass.
PNR_REF_EXE = gatesyn --orfs -ref $(1)
PNR_STAGES_VARS = SYNTH_GATESYN_STAGES=$(1)
EQ_JOB = python3 $(CURDIR)/tools/eq_job.py $(1) $(SYNTH_PLATFORM) $(PNR_CORES)
EQ_CMD = eqcheck --config job.yaml
