+incdir+dv/unit/ghash
dv/unit/ghash/jice_ghash_tb_pkg.sv
dv/unit/ghash/tb_jice_ghash.sv
