+incdir+dv/cfg
dv/cfg/jice_tb_cfg_bc_pkg.sv
