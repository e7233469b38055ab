# Settings of the stock OpenROAD flow (OpenROAD-flow-scripts) for the Omaha-DSP core complex on
# ASAP7, shared by both configurations. The Makefile passes OD_ROOT (the repository), OD_TOP
# (od_top or od_top_sensor_hub), OD_NICKNAME and OD_VERILOG_FILES (the file list of rtl/od_top.f,
# which leaves out the simulation models of the ASAP7 RAM macros in rtl/common/tech: the flow
# takes the macros from their Liberty and LEF views).
export PLATFORM               = asap7
export DESIGN_NAME            = $(OD_TOP)
export DESIGN_NICKNAME        = $(OD_NICKNAME)

export SYNTH_HDL_FRONTEND     = slang
export VERILOG_FILES          = $(OD_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS   = $(OD_ROOT)/rtl/pkg
# The TCM banks map onto the platform's RAM macros through the RAM technology wrapper
# (od_ram_1p), which chooses the macro by bank depth: fakeram7_2048x39 (32 data and 7 check
# bits per lane) for the 64 KB TCMs of npu-control; fakeram7_256x32 for the data and
# fakeram_512x8 for the check bits of the smaller sensor-hub TCMs.
export VERILOG_DEFINES        = -D OD_TECH_ASAP7
export SDC_FILE               = $(OD_ROOT)/syn/od_top.sdc

# Keep the unit hierarchy so that area and timing can be reported per unit. -noabc skips only
# the generic ABC pass inside Yosys's synth; the flow's own ABC step still maps every unit to
# the library. With ADDER_MAP_FILE empty no full-adder cells are extracted: adders reach ABC as
# Kogge-Stone carry trees (the flow's default $lcu map). ABC maps each kept unit on its own and
# sees no arrival times at the unit's ports, so it may still rebuild an adder as a chain of
# majority cells; timing-critical arithmetic is structured in the RTL (parallel
# compare-and-select, values precomputed a stage earlier).
export SYNTH_HIERARCHICAL     = 1
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE         =
# The flow takes ABC's clock period from the SDC with a pattern that does not match the Tcl
# variable used there (-period $core_period) and would pass none: state it here, equal to
# core_period in od_top.sdc (ps).
export ABC_CLOCK_PERIOD_IN_PS = 2500

OD_RAM_MACROS                 = fakeram7_2048x39 fakeram7_256x32 fakeram_512x8
export ADDITIONAL_LEFS        = $(foreach m,$(OD_RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS        = $(foreach m,$(OD_RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Slow corner for setup, fast corner for hold.
export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION       = 40
export PLACE_DENSITY          = 0.55
export MACRO_PLACE_HALO       = 2 2
