+incdir+dv/unit/model_inline
dv/env/jice_env_spec_pkg.sv
dv/unit/model_inline/tb_jice_ref_inline_selftest.sv
