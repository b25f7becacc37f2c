rtl/ghash/jice_ghash_pkg.sv
rtl/ghash/jice_gf128_mul.sv
rtl/ghash/jice_ghash_lookahead.sv
rtl/ghash/jice_ghash.sv
