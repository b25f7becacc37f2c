+incdir+dv/unit/fmt
dv/unit/fmt/jice_fmt_tb_pkg.sv
dv/unit/fmt/tb_jice_fmt.sv
