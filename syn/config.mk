# OpenROAD flow (ORFS) settings: synthesis and timing of the multi-camera configuration on
# ASAP7. Used by make synth as DESIGN_CONFIG; FV_ROOT is the repository root.
FV_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM        = asap7
# What is synthesized (syn/fv_synth.py and make synth-unit set these): a unit's top with the
# parameters of its instance (FV_SYNTH_PARAMS: name value pairs, ORFS VERILOG_TOP_PARAMS), or a
# configuration's top level with the units as black boxes (FV_SYNTH_BLACKBOXES: module names).
FV_SYNTH_TOP        ?= fv_venc_multicam
FV_SYNTH_F          ?= rtl/fv_venc_multicam.f
FV_SYNTH_SDC        ?= $(FV_ROOT)/syn/fv_venc.sdc
FV_SYNTH_PARAMS     ?=
FV_SYNTH_BLACKBOXES ?=
export DESIGN_NAME     = $(FV_SYNTH_TOP)
export DESIGN_NICKNAME = $(FV_SYNTH_TOP)
export VERILOG_TOP_PARAMS = $(FV_SYNTH_PARAMS)
export SYNTH_BLACKBOXES   = $(FV_SYNTH_BLACKBOXES)

# Sources: the .v and .sv lines of the file list, each once (the +incdir line is below).
export VERILOG_FILES        = $(addprefix $(FV_ROOT)/,$(sort $(filter %.v %.sv,\
                                $(shell cat $(FV_ROOT)/$(FV_SYNTH_F)))))
export VERILOG_INCLUDE_DIRS = $(FV_ROOT)/rtl/include
export VERILOG_DEFINES      = -DFV_ASAP7
export SDC_FILE             = $(FV_SYNTH_SDC)

# Front end and synthesis options. SYNTH_ARGS = -noabc drops only the ABC pass of Yosys's own
# synth command; the flow's synthesis script still maps the logic to cells with abc (its own
# ABC script, the SDC's clock period as target). An empty ADDER_MAP_FILE leaves adders to that
# mapping instead of the flow's adder map.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Memory macros that the RAM wrappers (fv_ram_sp, fv_ram_1r1w) instantiate under FV_ASAP7:
# one-port fakeram7 and 1R1W fakeregfile. Their liberty views are single-corner.
FV_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
            fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(FV_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Corners: slow (WC) for setup, fast (BC) for hold.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
