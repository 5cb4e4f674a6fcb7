[tasks]
slots slot_checks core_harness
slots_bmc slot_checks core_harness
probes core_harness
blocks dma_harness
owner core_harness
data core_harness
progress core_harness
cover core_harness
reach reach_harness
combined combined_harness
full full_harness
induction core_harness

[options]
slots: mode prove
slots: timeout 7200
slots_bmc: mode bmc
slots_bmc: depth 40
probes: mode bmc
probes: depth 170
probes: timeout 14400
blocks: mode bmc
blocks: depth 170
blocks: timeout 14400
owner: mode bmc
owner: depth 170
owner: timeout 14400
data: mode bmc
data: depth 170
data: timeout 14400
progress: mode bmc
progress: depth 800
progress: timeout 3600
cover: mode cover
cover: depth 100
cover: timeout 3600
reach: mode bmc
reach: depth 59
reach: expect fail
reach: timeout 14400
reach: vcd off
combined: mode bmc
combined: depth 170
combined: timeout 14400
full: mode bmc
full: depth 46
full: expect fail
full: timeout 14400
full: vcd off
induction: mode prove
induction: timeout 14400

[engines]
slots: abc pdr
slots_bmc: smtbmc bitwuzla
probes: abc bmc3
blocks: abc bmc3
owner: abc bmc3
data: abc bmc3
progress: abc bmc3
cover: smtbmc yices
reach: abc bmc3
combined: abc bmc3
full: abc bmc3
induction: abc pdr

[script]
read_slang -D SYNTHESIS -D LNC_FORMAL_SMALL_MEMORY --ignore-assertions --blackboxed-module lnc_clock_gate --blackboxed-module lnc_sram_1p_array --blackboxed-module lnc_sram_1r1w_array --blackboxed-module lnc_regs_counters --top lnc_cluster_formal_dut -F rtl/cluster.f lnc_cluster_formal_pkg.sv lnc_cluster_formal_dut.sv
delete =lnc_clock_gate =lnc_sram_1p_array =lnc_sram_1r1w_array
read_slang -D FORMAL --top lnc_clock_gate lnc_cluster_formal_clock_gate.sv
read_verilog -sv lnc_cluster_formal_sram_1p.sv lnc_cluster_formal_sram_1r1w.sv
dma_harness: read_slang -D FORMAL -D LNC_FORMAL_SMALL_MEMORY -D LNC_FORMAL_DMA_WRITES --top lnc_cluster_formal rtl/pkg/lnc_pkg.sv lnc_reissue_bound_pkg.sv lnc_cluster_formal_pkg.sv lnc_cluster_formal_dut_stub.sv lnc_cluster_checks.sv lnc_cluster_formal_core.sv lnc_cluster_formal_memory.sv lnc_cluster_formal_dma.sv lnc_cluster_formal.sv
full_harness: read_slang -D FORMAL -D LNC_FORMAL_SMALL_MEMORY -D LNC_FORMAL_DMA_WRITES -D LNC_FORMAL_REACH --top lnc_cluster_formal rtl/pkg/lnc_pkg.sv lnc_reissue_bound_pkg.sv lnc_cluster_formal_pkg.sv lnc_cluster_formal_dut_stub.sv lnc_cluster_checks.sv lnc_cluster_formal_core.sv lnc_cluster_formal_memory.sv lnc_cluster_formal_dma.sv lnc_cluster_formal.sv
reach: read_slang -D FORMAL -D LNC_FORMAL_SMALL_MEMORY -D LNC_FORMAL_NO_DMA -D LNC_FORMAL_REACH --top lnc_cluster_formal rtl/pkg/lnc_pkg.sv lnc_reissue_bound_pkg.sv lnc_cluster_formal_pkg.sv lnc_cluster_formal_dut_stub.sv lnc_cluster_checks.sv lnc_cluster_formal_core.sv lnc_cluster_formal_memory.sv lnc_cluster_formal_dma.sv lnc_cluster_formal.sv
combined: read_slang -D FORMAL -D LNC_FORMAL_SMALL_MEMORY -D LNC_FORMAL_NO_DMA --top lnc_cluster_formal rtl/pkg/lnc_pkg.sv lnc_reissue_bound_pkg.sv lnc_cluster_formal_pkg.sv lnc_cluster_formal_dut_stub.sv lnc_cluster_checks.sv lnc_cluster_formal_core.sv lnc_cluster_formal_memory.sv lnc_cluster_formal_dma.sv lnc_cluster_formal.sv
core_harness: read_slang -D FORMAL -D LNC_FORMAL_SMALL_MEMORY --top lnc_cluster_formal rtl/pkg/lnc_pkg.sv lnc_reissue_bound_pkg.sv lnc_cluster_formal_pkg.sv lnc_cluster_formal_dut_stub.sv lnc_cluster_checks.sv lnc_cluster_formal_core.sv lnc_cluster_formal_memory.sv lnc_cluster_formal_dma.sv lnc_cluster_formal.sv
hierarchy -top lnc_cluster_formal
delete lnc_cluster_formal_dut/t:*lnc_regs_counters
delete =*lnc_regs_counters
slot_checks: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.slot_* %d
probes: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.probe_* %d
blocks: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.block_* %d
owner: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.owner_* %d
data: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.data_* %d
progress: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.progress_* %d
reach: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.reach_* lnc_cluster_formal/reach_* lnc_cluster_formal/*.probe_* lnc_cluster_formal/*.block_* lnc_cluster_formal/*.owner_* lnc_cluster_formal/*.data_* %u %u %u %u %u %d
combined: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.probe_* lnc_cluster_formal/*.block_* lnc_cluster_formal/*.owner_* lnc_cluster_formal/*.data_* %u %u %u %d
full: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.reach_* lnc_cluster_formal/reach_* lnc_cluster_formal/*.slot_* lnc_cluster_formal/*.probe_* lnc_cluster_formal/*.block_* lnc_cluster_formal/*.owner_* lnc_cluster_formal/*.data_* %u %u %u %u %u %u %d
induction: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.slot_* lnc_cluster_formal/*.probe_* lnc_cluster_formal/*.data_* %u %u %d
prep -top lnc_cluster_formal
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
async2sync -nolower
memory_map
setundef -zero -init lnc_cluster_formal_dut
flatten
opt -full
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
techmap
opt_clean
setundef -zero
tee -o model.stat stat

[files]
rtl ../../../rtl
../../common/lnc_reissue_bound_pkg.sv
lnc_cluster_formal_pkg.sv
lnc_cluster_formal_clock_gate.sv
lnc_cluster_formal_sram_1p.sv
lnc_cluster_formal_sram_1r1w.sv
lnc_cluster_formal_dut.sv
lnc_cluster_formal_dut_stub.sv
lnc_cluster_checks.sv
lnc_cluster_formal_core.sv
lnc_cluster_formal_memory.sv
lnc_cluster_formal_dma.sv
lnc_cluster_formal.sv
