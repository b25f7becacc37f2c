rtl/pkg/jice_cfg_zgw_pkg.sv
rtl/pkg/jice_pkg.sv
