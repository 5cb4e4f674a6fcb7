-F ../../rtl/cluster.f
../common/lnc_tb_reset_settle.sv
lnc_tb_pkg.sv
lnc_axi_if.sv
lnc_core_if.sv
lnc_apb_if.sv
lnc_ref_model.sv
../common/lnc_reissue_bound_pkg.sv
lnc_ring_monitor.sv
lnc_home_slot_bind.sv
lnc_axi_mem_model.sv
lnc_dma_master.sv
lnc_apb_driver.sv
lnc_core_model.sv
lnc_cluster_env.sv
lnc_workloads.sv
lnc_directed.sv
lnc_fault_sweeps.sv
lnc_notice_tests.sv
lnc_progress_tests.sv
lnc_same_line_tests.sv
lnc_system_tests.sv
lnc_home_tests.sv
lnc_bound_tests.sv
lnc_victim_tests.sv
lnc_stress_tests.sv
lnc_port_fault_tests.sv
lnc_given_up_tests.sv
lnc_ring_bind.sv
tb_cluster.sv
tb_cluster_formal.sv
tb_cluster_full.sv
-F ../formal/cluster/sim.f
