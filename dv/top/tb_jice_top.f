+incdir+dv/top/tests
dv/top/jice_regmap_pkg.sv
dv/top/jice_top_test_pkg.sv
dv/top/tb_jice_top.sv
