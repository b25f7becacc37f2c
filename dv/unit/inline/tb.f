+incdir+dv/unit/inline
rtl/common/jice_fifo.sv
rtl/common/jice_spill_reg.sv
rtl/common/jice_clk_gate.sv
rtl/common/jice_gated_reg.sv
rtl/common/jice_ram_2p.sv
rtl/aes/jice_aes_pkg.sv
rtl/core/jice_gcm_core_pkg.sv
rtl/common/jice_ram_fifo.sv
-f rtl/inline/inline.f
dv/unit/inline/jice_tb_inl_cfg_pkg.sv
dv/unit/inline/jice_tb_inl_if.sv
dv/unit/inline/jice_tb_inl_pkg.sv
dv/unit/inline/tb_jice_inl.sv
