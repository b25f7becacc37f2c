+incdir+dv/unit/ctx
+incdir+dv/unit/dma_common
rtl/aes/jice_aes_pkg.sv
rtl/inline/jice_inl_pkg.sv
-f rtl/ctx/ctx.f
dv/unit/ctx/jice_tb_ctx_cfg_pkg.sv
dv/unit/ctx/jice_tb_ctx_if.sv
dv/unit/ctx/jice_tb_ctx_pkg.sv
dv/unit/ctx/tb_jice_ctx.sv
