rtl/pkg/jice_cfg_bc_pkg.sv
rtl/pkg/jice_pkg.sv
