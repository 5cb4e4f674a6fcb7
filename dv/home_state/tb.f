-F ../../rtl/home_state.f
tb_lnc_home_state_env.sv
tb_lnc_home_state_small.sv
tb_lnc_home_state_large.sv
tb_lnc_home_state_one_home.sv
tb_lnc_home_state_default.sv
