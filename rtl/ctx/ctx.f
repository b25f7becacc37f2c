rtl/ctx/jice_ctx_pkg.sv
rtl/ctx/jice_ctx_ram.sv
rtl/ctx/jice_ctx_frames.sv
rtl/ctx/jice_ctx_pn.sv
rtl/ctx/jice_ctx_pn_event.sv
rtl/ctx/jice_ctx_hpow.sv
rtl/ctx/jice_ctx_drain.sv
rtl/ctx/jice_ctx.sv
