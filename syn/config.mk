export PLATFORM = asap7
export DESIGN_NAME = $(SYN_UNIT)
export DESIGN_NICKNAME = $(SYN_UNIT)
export VERILOG_FILES = $(SYN_VERILOG_FILES)
export VERILOG_DEFINES = -DASD_SYN_FAKERAM
export SDC_FILE = $(SYN_DIR)/constraints.sdc
# Share of the clock period given to the logic outside a unit, at every port but the clock
export PORT_DELAY_SHARE = 0.3
ifneq ($(SYN_TOP_PARAMS),)
export VERILOG_TOP_PARAMS = $(SYN_TOP_PARAMS)
endif

# STAGE
# SYN_STAGE is floorplan for the runs of make syn-unit and make synth, which stop after the
# first floorplan step, and pnr for the layouts of make pnr. The SDC reads it to decide how
# the reset is timed.
export SYN_STAGE ?= floorplan
ifeq ($(SYN_STAGE),pnr)
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_final.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SYN_DIR)/pnr_cts.tcl
# Hold is repaired before detailed route, whose wires can take a few picoseconds off it
export HOLD_SLACK_MARGIN = 20
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# FAKERAM MACROS
FAKERAMS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
FAKERAM_LEFS = $(foreach macro,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(macro).lef)
FAKERAM_LIBS = $(foreach macro,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# UNIT MODELS
# Units named in SYN_BLACKBOXES are read as black boxes and timed with the Liberty and LEF
# models written from their own floorplan under SYN_MODEL_HOME. The Liberty models are kept
# out of ADDITIONAL_LIBS and given to OpenROAD through the corner's list only. Yosys would
# otherwise read them as cells without parameters and reject the overrides (NUM_PE) that
# read_slang keeps on a black-boxed instance.
export SYNTH_BLACKBOXES = $(SYN_BLACKBOXES)
ifneq ($(SYN_BLACKBOXES),)
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/blackbox_params.tcl
endif
unit_model = $(SYN_MODEL_HOME)/$(1)/results/asap7/$(1)/base/$(1)
UNIT_LEFS = $(foreach unit,$(SYN_BLACKBOXES),$(call unit_model,$(unit)).lef)
UNIT_LIBS = $(foreach unit,$(SYN_BLACKBOXES),$(call unit_model,$(unit))_WC.lib)

# HIERARCHICAL SYNTHESIS
# A unit built from many copies of a few cells is synthesized with its large modules kept, and
# equal copies merged first, so each cell is mapped once.
ifeq ($(SYN_HIERARCHICAL),1)
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/dedup.tcl
endif

export ADDITIONAL_LEFS = $(FAKERAM_LEFS) $(UNIT_LEFS)
export ADDITIONAL_LIBS = $(FAKERAM_LIBS)

# CORNERS
# The bottom-up runs of make synth use the slow corner alone. A unit's timing model takes
# minutes per corner to write, and the fast corner serves hold, which is not checked before
# placement.
export CORNER = WC
ifeq ($(SYN_MODEL_HOME),)
export CORNERS = WC BC
else
export CORNERS = WC
endif
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(UNIT_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6

# FLOORPLAN
# A layout whose die is set by its RAM macros or by its ports takes its die, and any macro
# places, from a file of its own, syn/floorplan/<run>.mk, in place of the utilization above.
ifneq ($(PNR_RUN),)
-include $(SYN_DIR)/floorplan/$(PNR_RUN).mk
endif
