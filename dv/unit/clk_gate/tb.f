// Clock gate unit test; also lists the ASAP7 models, used with JICE_ASAP7_CELLS
-f dv/tech/asap7/asap7_models.f
dv/unit/clk_gate/tb_jice_clk_gate.sv
