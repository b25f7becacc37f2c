+incdir+dv/unit/model_inline
dv/unit/model_inline/tb_jice_ref_inline_selftest.sv
