dv/unit/cmac/tb_jice_cmac_chain.sv
