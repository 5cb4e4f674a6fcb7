-F ../../rtl/node.f
tb_lnc_node_snoop_ref.sv
tb_lnc_node_snoop.sv
