`verilator_config
// Lint waivers, each with its reason

// The package defines more constants and configurations than any one unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lnc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lnc_node_pkg.sv"

// The synchronizer's last stage is the block's asynchronous reset, so its flops are both
lint_off -rule SYNCASYNCNET -file "*rtl/common/lnc_reset_sync.sv"
