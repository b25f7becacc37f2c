+incdir+dv/env
dv/env/jice_env_spec_pkg.sv
dv/env/jice_rst_if.sv
dv/env/jice_apb_if.sv
dv/env/jice_axi_if.sv
dv/env/jice_kl_if.sv
dv/env/jice_axis_src_if.sv
dv/env/jice_axis_snk_if.sv
dv/env/jice_inl_probe_if.sv
dv/env/jice_cov_probe_if.sv
dv/env/jice_axi_checker.sv
dv/env/jice_axis_checker.sv
dv/env/jice_env_pkg.sv
