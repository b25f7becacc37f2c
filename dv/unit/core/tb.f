+incdir+dv/unit/core
dv/unit/core/jice_core_tb_pkg.sv
dv/unit/core/tb_jice_gcm_core.sv
dv/env/jice_ram_fifo_order_bind.sv
