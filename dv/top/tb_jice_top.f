+incdir+dv/top/tests
dv/top/jice_regmap_pkg.sv
dv/top/jice_top_test_pkg.sv
dv/env/jice_ram_fifo_order_bind.sv
dv/top/tb_jice_top.sv
