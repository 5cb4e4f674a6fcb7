[tasks]
slots slot_checks
slots_bmc slot_checks
probes
blocks
owner
data
progress
cover

[options]
slots: mode prove
slots: depth 16
slots_bmc: mode bmc
slots_bmc: depth 40
probes: mode bmc
probes: depth 120
probes: timeout 3600
blocks: mode bmc
blocks: depth 120
blocks: timeout 3600
owner: mode bmc
owner: depth 120
owner: timeout 3600
data: mode bmc
data: depth 120
data: timeout 3600
progress: mode bmc
progress: depth 800
progress: timeout 3600
cover: mode cover
cover: depth 100
cover: timeout 3600

[engines]
slots: smtbmc bitwuzla
slots_bmc: smtbmc bitwuzla
probes: abc bmc3
blocks: abc bmc3
owner: abc bmc3
data: abc bmc3
progress: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --ignore-assertions --top lnc_cluster_formal_dut -F rtl/cluster.f lnc_cluster_formal_dut.sv
blocks: read_slang -D FORMAL -D LNC_FORMAL_DMA_WRITES --top lnc_cluster_formal rtl/pkg/lnc_pkg.sv lnc_cluster_formal_dut_stub.sv lnc_cluster_checks.sv lnc_cluster_formal_core.sv lnc_cluster_formal_memory.sv lnc_cluster_formal_dma.sv lnc_cluster_formal.sv
~blocks: read_slang -D FORMAL --top lnc_cluster_formal rtl/pkg/lnc_pkg.sv lnc_cluster_formal_dut_stub.sv lnc_cluster_checks.sv lnc_cluster_formal_core.sv lnc_cluster_formal_memory.sv lnc_cluster_formal_dma.sv lnc_cluster_formal.sv
hierarchy -top lnc_cluster_formal
slot_checks: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.slot_* %d
probes: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.probe_* %d
blocks: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.block_* %d
owner: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.owner_* %d
data: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.data_* %d
progress: chformal -assert -remove lnc_cluster_formal/t:$check lnc_cluster_formal/*.progress_* %d
prep -top lnc_cluster_formal
memory_map
setundef -zero -init lnc_cluster_formal_dut
opt -fast

[files]
rtl ../../../rtl
lnc_cluster_formal_dut.sv
lnc_cluster_formal_dut_stub.sv
lnc_cluster_checks.sv
lnc_cluster_formal_core.sv
lnc_cluster_formal_memory.sv
lnc_cluster_formal_dma.sv
lnc_cluster_formal.sv
