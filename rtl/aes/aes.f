rtl/aes/jice_aes_pkg.sv
rtl/aes/jice_aes_round.sv
rtl/aes/jice_aes_unrolled.sv
rtl/aes/jice_aes_iter.sv
rtl/aes/jice_aes.sv
