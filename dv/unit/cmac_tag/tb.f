dv/unit/cmac_tag/tb_jice_tag_join.sv
