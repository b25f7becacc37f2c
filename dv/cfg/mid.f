+incdir+dv/cfg
dv/cfg/jice_tb_cfg_mid_pkg.sv
