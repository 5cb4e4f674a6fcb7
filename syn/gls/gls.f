+define+LNC_TB_DUT=lnc_cluster_netlist
+define+LNC_TB_CFG=FormalCfg
../../rtl/pkg/lnc_pkg.sv
../../dv/common/lnc_tb_reset_settle.sv
../../dv/tb/lnc_tb_pkg.sv
../../dv/tb/lnc_axi_if.sv
../../dv/tb/lnc_core_if.sv
../../dv/tb/lnc_apb_if.sv
../../dv/tb/lnc_ref_model.sv
../../dv/common/lnc_reissue_bound_pkg.sv
../../dv/tb/lnc_ring_monitor.sv
../../dv/tb/lnc_home_slot_bind.sv
../../dv/tb/lnc_axi_mem_model.sv
../../dv/tb/lnc_dma_master.sv
../../dv/tb/lnc_apb_driver.sv
../../dv/tb/lnc_core_model.sv
../../dv/tb/lnc_cluster_env.sv
../../dv/tb/lnc_workloads.sv
../../dv/tb/lnc_directed.sv
../../dv/tb/lnc_fault_sweeps.sv
../../dv/tb/lnc_notice_tests.sv
../../dv/tb/lnc_progress_tests.sv
../../dv/tb/lnc_same_line_tests.sv
../../dv/tb/lnc_system_tests.sv
../../dv/tb/lnc_home_tests.sv
../../dv/tb/lnc_bound_tests.sv
../../dv/tb/lnc_victim_tests.sv
../../dv/tb/lnc_stress_tests.sv
../../dv/tb/lnc_port_fault_tests.sv
../../dv/tb/lnc_given_up_tests.sv
../../dv/tb/tb_cluster.sv
../../dv/tb/tb_cluster_formal.sv
../../dv/tb/tb_cluster_full.sv
lnc_cluster_netlist.sv
../asap7/ICGx1_ASAP7_75t_R.v
../asap7/fakeram7_128x64.v
../asap7/fakeram7_2048x39.v
../asap7/fakeram7_256x256.v
../asap7/fakeram7_256x32.v
../asap7/fakeram7_256x34.v
../asap7/fakeram7_64x21.v
../asap7/fakeram7_64x25.v
../asap7/fakeram7_64x256.v
../asap7/fakeram7_64x28.v
../asap7/fakeregfile_128x64.v
../asap7/fakeregfile_32x46.v
../asap7/fakeregfile_64x64.v
