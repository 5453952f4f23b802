# layout of one unit (PNR_UNIT) from its synthesized netlist (PPL_NETLIST) on asap7
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PPL_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))ppl.sdc

# SRAM macros behind the RAM wrappers, built with PPL_SRAM_MACROS
PPL_RAMS = fakeram7_256x32 fakeram7_2048x39 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256
PPL_REGFILES = fakeregfile_64x64 fakeregfile_128x64
PPL_MACROS = $(PPL_RAMS) $(PPL_REGFILES)

# The register-file abstracts leave a 0.1 um strip of M4 open beside their pins, where the router's vias on the
# pins break the spacing rules to the obstruction. The flow reads copies (PPL_LEF_DIR, made by the pnr target with
# macro_lef.awk) whose M4 obstruction covers the whole macro, as the fakeram abstracts have it.
export ADDITIONAL_LEFS = $(foreach macro,$(PPL_RAMS),$(PLATFORM_DIR)/lef/$(macro).lef) \
  $(foreach macro,$(PPL_REGFILES),$(PPL_LEF_DIR)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PPL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# the register-file macros have their M4 pins 0.076 um from their M4 obstruction, and a 2 um halo left the router no
# room to reach them without spacing faults
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fake.*
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 6

# slow corner for synthesis and repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair aims 20 ps above zero, because it runs on wires estimated before detailed routing and the routed wires
# took 10 to 20 ps of hold slack back at the fast corner. In the log writer, whose register-file macros clock some
# 270 ps ahead of the flops they feed, a repair to zero also left one read path 1 ps short at the slow corner.
export HOLD_SLACK_MARGIN = 20
# the map pipeline's routed tree reached an output register 20 ps sooner than the estimate, which used up that margin,
# and in the energy unit it left the fast-corner hold of an output port (ceiling) 5.6 ps short after routing
ifneq ($(filter $(PNR_UNIT),ppl_map ppl_nrg),)
export HOLD_SLACK_MARGIN = 40
endif

# Repair after the tree stops at buffers for 20% of the instances, so a second repair with a higher limit follows it
# where that is too few. The log writer's tree reaches its inputs some 620 ps after the clock pin at the slow corner,
# and the early port clock launches at 75 ps, so each input needs about 450 ps of hold buffers there. In the map
# pipeline the larger margin above took the first repair to its limit.
ifneq ($(filter $(PNR_UNIT),ppl_jrnl ppl_map),)
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))cts_hold.tcl
endif

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
