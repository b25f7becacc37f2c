+incdir+dv/unit/model
dv/env/jice_env_spec_pkg.sv
dv/unit/model/tb_jice_ref_selftest.sv
