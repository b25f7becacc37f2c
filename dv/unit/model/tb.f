+incdir+dv/unit/model
dv/unit/model/tb_jice_ref_selftest.sv
