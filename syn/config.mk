# OpenROAD flow settings of Jerez-ICE on ASAP7. syn/run_synth sets DESIGN_NAME, VERILOG_FILES,
# RESULTS and the work folders; everything else is fixed here.
export PLATFORM             = asap7
export SYNTH_HDL_FRONTEND   = slang
# -noabc keeps adders as the platform's fast structures (ripple chains otherwise)
export SYNTH_ARGS           = -noabc
export VERILOG_INCLUDE_DIRS = $(JICE_ROOT)/rtl/common
# Assertions off; RAM wrappers map to the platform's macros, clock gates to its ICG cell
export VERILOG_DEFINES      = -DJICE_NO_ASSERT -DJICE_ASAP7_MACROS -DJICE_ASAP7_CELLS
export SDC_FILE             = $(JICE_ROOT)/syn/jice.sdc
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE       =
export MACRO_PLACE_HALO     = 2 2
export CORE_UTILIZATION     = 50
export PLACE_DENSITY        = 0.60
export SYNTH_HIERARCHICAL   = 0

# Memory macros of the platform that the RAM wrappers may instantiate
JICE_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram_256x128 fakeram_256x64 \
              fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(JICE_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(JICE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
