`verilator_config
// Lint waivers, each with its reason

// The package defines more constants and configurations than any one unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lnc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lnc_node_pkg.sv"
