+define+LNC_TB_DUT=lnc_tb_ideal_cluster
../../rtl/pkg/lnc_pkg.sv
../common/lnc_tb_reset_settle.sv
../tb/lnc_tb_pkg.sv
../tb/lnc_axi_if.sv
../tb/lnc_core_if.sv
../tb/lnc_apb_if.sv
../tb/lnc_ref_model.sv
../common/lnc_reissue_bound_pkg.sv
../tb/lnc_ring_monitor.sv
../tb/lnc_home_slot_bind.sv
../tb/lnc_axi_mem_model.sv
../tb/lnc_dma_master.sv
../tb/lnc_apb_driver.sv
../tb/lnc_core_model.sv
../tb/lnc_cluster_env.sv
../tb/lnc_workloads.sv
../tb/lnc_directed.sv
../tb/lnc_fault_sweeps.sv
../tb/lnc_notice_tests.sv
../tb/lnc_progress_tests.sv
../tb/lnc_same_line_tests.sv
../tb/lnc_system_tests.sv
../tb/lnc_home_tests.sv
../tb/lnc_bound_tests.sv
../tb/lnc_victim_tests.sv
../tb/lnc_stress_tests.sv
../tb/lnc_port_fault_tests.sv
../tb/lnc_given_up_tests.sv
../tb/tb_cluster.sv
../tb/tb_cluster_formal.sv
lnc_tb_ideal_cluster.sv
tb_selftest_loopback.sv
tb_selftest_ref_model.sv
