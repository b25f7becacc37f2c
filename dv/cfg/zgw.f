+incdir+dv/cfg
dv/cfg/jice_tb_cfg_zgw_pkg.sv
