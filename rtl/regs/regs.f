+incdir+rtl/regs
rtl/regs/jice_regs_map_pkg.sv
rtl/regs/jice_regs_pkg.sv
rtl/regs/jice_regs_irq.sv
rtl/regs/jice_regs_apb.sv
rtl/regs/jice_regs_coal.sv
rtl/regs/jice_regs_core.sv
rtl/regs/jice_regs.sv
