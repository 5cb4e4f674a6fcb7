-F ../../rtl/common.f
../../rtl/pkg/lnc_node_pkg.sv
../../rtl/node/lnc_node_req_issue.sv
../../rtl/node/lnc_node_req_fill.sv
../../rtl/node/lnc_node_req_notice.sv
../../rtl/node/lnc_node_req.sv
lnc_node_req_tb.sv
