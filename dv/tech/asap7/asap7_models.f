// Simulation of the ASAP7 technology mappings: build with +define+JICE_ASAP7_MACROS (RAM
// wrappers over 4,096 bits on the platform's macros) and +define+JICE_ASAP7_CELLS (clock gates
// on the platform's ICG cell). Lists the two macro-grid wrappers of rtl/common, which the RTL
// list leaves out, and models of every macro they can instantiate and of the ICG cell.
dv/tech/asap7/jice_asap7_model_pkg.sv
rtl/common/jice_ram_1p_asap7.sv
rtl/common/jice_ram_2p_asap7.sv
dv/tech/asap7/jice_asap7_sram_model.sv
dv/tech/asap7/jice_asap7_regfile_model.sv
dv/tech/asap7/fakeram7_256x256.sv
dv/tech/asap7/fakeram7_64x256.sv
dv/tech/asap7/fakeram7_128x64.sv
dv/tech/asap7/fakeram_256x128.sv
dv/tech/asap7/fakeram_256x64.sv
dv/tech/asap7/fakeram7_256x32.sv
dv/tech/asap7/fakeregfile_128x64.sv
dv/tech/asap7/fakeregfile_64x64.sv
dv/tech/asap7/fakeregfile_32x46.sv
dv/tech/asap7/ICGx1_ASAP7_75t_R.sv
