# OpenROAD flow settings of Jerez-ICE on ASAP7. syn/run_synth sets DESIGN_NAME, VERILOG_FILES,
# JICE_CONFIG and the work folders; everything else is fixed here.
export PLATFORM             = asap7
export SYNTH_HDL_FRONTEND   = slang
# -noabc keeps adders as the platform's fast structures (ripple chains otherwise)
export SYNTH_ARGS           = -noabc
export VERILOG_INCLUDE_DIRS = $(JICE_ROOT)/rtl/common $(JICE_ROOT)/rtl/pkg
# Assertions off; RAM wrappers map to the platform's macros, clock gates to its ICG cell
export VERILOG_DEFINES      = -DJICE_NO_ASSERT -DJICE_ASAP7_MACROS -DJICE_ASAP7_CELLS
export SDC_FILE             = $(JICE_ROOT)/syn/jice.sdc
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE       =
export MACRO_PLACE_HALO     = 2 2
# Memory macros in columns at the left and right edges of the core, every pin edge facing the
# core (the flow's macro placer set three macros in a row with their pin edges facing each other
# across a 4 um channel, and global routing failed on it)
export MACRO_PLACEMENT_TCL  = $(JICE_ROOT)/syn/macro_place.tcl
# Hold repair after clock tree synthesis and after global routing aims at 20 ps of slack rather
# than 0: the macros' Liberty files have one corner (the slow figures, a 50 ps hold at the fast
# corner too), a macro's clock pin arrives up to about 90 ps after the launching flops, and a
# repair to exactly 0 left -1.1 ps at the context store's macro data inputs at the fast corner
# after routing's parasitics
export HOLD_SLACK_MARGIN    = 20
export CORE_UTILIZATION     = 50
export PLACE_DENSITY        = 0.60

# Modules of over SYNTH_MINIMUM_KEEP_SIZE NAND2 equivalents (the platform's 1,000) keep their
# hierarchy, so the statistics give the area of each submodule; smaller ones fold into their
# parents.
export SYNTH_HIERARCHICAL   = 1

# The configuration is the top-level parameter Cfg, given to the slang front end as
# -G Cfg=VALUE through the flow's VERILOG_TOP_PARAMS. JICE_CONFIG selects the value: the two
# shipped configurations of jice_cfg_pkg, or mid, the non-shipped configuration of the test plan
# (the same value as TbCfg of the testbench's mid package).
JICE_CONFIG ?= zgw
JICE_CFG_zgw = jice_cfg_pkg::JiceCfgZonalGateway
JICE_CFG_bc  = jice_cfg_pkg::JiceCfgBodyController
JICE_CFG_mid = '{DataWidth:128,NumQueues:4,NumContexts:64,PrefetchDepth:2,MaxJobs:16,$\
               MaxReadBursts:8,RobBeats:64,AesUnrolled:0,AesKeySizes:1,GhashLanes:2,$\
               GhashMulStages:1,InlFrameBytes:2000,SecureRegs:1}
ifeq ($(JICE_CFG_$(JICE_CONFIG)),)
  $(error JICE_CONFIG must be zgw, bc or mid)
endif
export VERILOG_TOP_PARAMS   = Cfg $(JICE_CFG_$(JICE_CONFIG))

# dfflibmap takes a flop with a true Q output before any with only QN, whatever the area, and
# the only Q-output rising-edge flop of the library is DFFHQx4 (0.3645 um^2). With it excluded,
# plain flops map to DFFHQNx1 (0.2916 um^2) and an inverter that ABC often absorbs. The
# platform's list is repeated here because its config.mk assigns it after this file is read.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFHQx4_ASAP7_75t_R

# Memory macros of the platform that the RAM wrappers may instantiate
JICE_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram_256x128 fakeram_256x64 \
              fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(JICE_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(JICE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
