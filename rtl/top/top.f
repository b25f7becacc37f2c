rtl/top/jice_top.sv
