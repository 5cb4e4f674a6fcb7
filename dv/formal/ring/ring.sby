[tasks]
prove
refuse
cover
block_bound bound_model
block_reach bound_model

[options]
prove: mode prove
prove: depth 16
refuse: mode prove
refuse: depth 16
cover: mode cover
cover: depth 42
block_bound: mode prove
block_bound: depth 4
block_reach: mode bmc
block_reach: depth 45
block_reach: expect fail

[engines]
prove: smtbmc bitwuzla
refuse: smtbmc bitwuzla
cover: smtbmc yices
block_bound: smtbmc yices
block_reach: smtbmc yices

[script]
prove: read_slang -D FORMAL --top lnc_ring_formal lnc_pkg.sv lnc_rr_arbiter.sv lnc_ring_stop.sv lnc_ring_master.sv lnc_ring_formal.sv
refuse: read_slang -D FORMAL -D FREE_COMMANDS --top lnc_ring_formal lnc_pkg.sv lnc_rr_arbiter.sv lnc_ring_stop.sv lnc_ring_master.sv lnc_ring_formal.sv
cover: read_slang -D FORMAL --top lnc_ring_formal lnc_pkg.sv lnc_rr_arbiter.sv lnc_ring_stop.sv lnc_ring_master.sv lnc_ring_formal.sv
bound_model: read_slang -D FORMAL -D BLOCK_BOUND --top lnc_ring_formal lnc_pkg.sv lnc_rr_arbiter.sv lnc_ring_stop.sv lnc_ring_master.sv lnc_ring_formal.sv
prep -top lnc_ring_formal
bound_model: flatten
block_bound: chformal -remove lnc_ring_formal/block_granted_reach
block_bound: chformal -assert2assume lnc_ring_formal/t:$check lnc_ring_formal/*bound* %d
block_reach: chformal -assert2assume lnc_ring_formal/t:$check lnc_ring_formal/block_granted_reach %d
bound_model: setundef -zero -init
bound_model: opt -fast
bound_model: async2sync
bound_model: dffunmap
bound_model: opt_clean

[files]
../../../rtl/pkg/lnc_pkg.sv
../../../rtl/common/lnc_rr_arbiter.sv
../../../rtl/ring/lnc_ring_stop.sv
../../../rtl/ring/lnc_ring_master.sv
lnc_ring_formal.sv
