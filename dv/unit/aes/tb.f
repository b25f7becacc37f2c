dv/unit/aes/tb_jice_aes.sv
