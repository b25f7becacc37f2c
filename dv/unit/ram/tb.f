// RAM wrapper unit test; also lists the ASAP7 mappings and models, used with JICE_ASAP7_MACROS
-f dv/tech/asap7/asap7_models.f
dv/unit/ram/jice_tb_ram_1p_check.sv
dv/unit/ram/jice_tb_ram_2p_check.sv
dv/unit/ram/tb_jice_ram.sv
