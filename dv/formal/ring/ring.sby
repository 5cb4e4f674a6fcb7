[tasks]
prove
refuse
cover

[options]
prove: mode prove
prove: depth 16
refuse: mode prove
refuse: depth 16
cover: mode cover
cover: depth 42

[engines]
prove: smtbmc bitwuzla
refuse: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top lnc_ring_formal lnc_pkg.sv lnc_rr_arbiter.sv lnc_ring_stop.sv lnc_ring_master.sv lnc_ring_formal.sv
refuse: read_slang -D FORMAL -D FREE_COMMANDS --top lnc_ring_formal lnc_pkg.sv lnc_rr_arbiter.sv lnc_ring_stop.sv lnc_ring_master.sv lnc_ring_formal.sv
cover: read_slang -D FORMAL --top lnc_ring_formal lnc_pkg.sv lnc_rr_arbiter.sv lnc_ring_stop.sv lnc_ring_master.sv lnc_ring_formal.sv
prep -top lnc_ring_formal

[files]
../../../rtl/pkg/lnc_pkg.sv
../../../rtl/common/lnc_rr_arbiter.sv
../../../rtl/ring/lnc_ring_stop.sv
../../../rtl/ring/lnc_ring_master.sv
lnc_ring_formal.sv
