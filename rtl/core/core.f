rtl/core/jice_gcm_core_pkg.sv
rtl/core/jice_gcm_credit.sv
rtl/core/jice_gcm_admit.sv
rtl/core/jice_gcm_hpow.sv
rtl/core/jice_gcm_lend.sv
rtl/core/jice_gcm_fifo.sv
rtl/core/jice_gcm_out.sv
rtl/core/jice_gcm_core.sv
