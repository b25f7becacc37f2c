+incdir+rtl/common
rtl/common/jice_secded_pkg.sv
rtl/common/jice_fifo.sv
rtl/common/jice_ram_fifo.sv
rtl/common/jice_spill_reg.sv
rtl/common/jice_ram_1p.sv
rtl/common/jice_ram_2p.sv
rtl/common/jice_clk_gate.sv
rtl/common/jice_gated_reg.sv
rtl/common/jice_sync.sv
rtl/common/jice_rst_sync.sv
rtl/common/jice_hs_cdc.sv
rtl/common/jice_rr_arb.sv
rtl/common/jice_wrr_arb.sv
rtl/common/jice_secded_enc.sv
rtl/common/jice_secded_dec.sv
