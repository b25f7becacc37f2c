+incdir+rtl/pkg
rtl/pkg/jice_cfg_pkg.sv
rtl/pkg/jice_pkg.sv
