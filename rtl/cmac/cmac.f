rtl/cmac/jice_cmac_pkg.sv
rtl/cmac/jice_cmac_chain.sv
