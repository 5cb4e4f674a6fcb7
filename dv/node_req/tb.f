-F ../../rtl/node.f
lnc_node_req_tb.sv
