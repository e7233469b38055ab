# Settings of the stock OpenROAD flow (OpenROAD-flow-scripts) for the layout of the sensor-hub
# configuration on ASAP7, one unit at a time: one file shared by every unit. The Makefile's pnr
# section passes, per unit:
#   OD_ROOT           the repository
#   OD_UNIT           the unit's module (the design's top), as instantiated in od_top
#   OD_NAME           the name of the unit's run (its build folder)
#   OD_VERILOG_FILES  the unit's source files (syn/flist.sh of its .f lists)
#   OD_PARAMS         further top-level parameters, "NAME VALUE" pairs (the TCM's Base, Bytes)
#   OD_MACROS         the platform RAM macros the unit instantiates (empty for most units)
#   OD_UTILIZATION    the core utilisation in percent (lower for units with macros)
# Units laid out on their own time only what lies inside them; their ports carry the delays
# of syn/pnr.sdc.
export PLATFORM               = asap7
export DESIGN_NAME            = $(OD_UNIT)
export DESIGN_NICKNAME        = $(OD_NAME)

export SYNTH_HDL_FRONTEND     = slang
export VERILOG_FILES          = $(OD_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS   = $(OD_ROOT)/rtl/pkg
export VERILOG_DEFINES        = -D OD_TECH_ASAP7
# Every unit is elaborated with the sensor-hub configuration, as od_top_sensor_hub does.
export VERILOG_TOP_PARAMS     = Cfg od_pkg::OD_CFG_SENSOR_HUB $(OD_PARAMS)
export SDC_FILE               = $(OD_ROOT)/syn/pnr.sdc

# A unit is small enough to synthesize flat. -noabc skips only Yosys's generic ABC pass; the
# flow's own ABC step maps to the library. No full-adder extraction (empty ADDER_MAP_FILE).
export SYNTH_HIERARCHICAL     = 0
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE         =
# equal to core_period in syn/pnr.sdc (ps): the flow's period pattern does not read it there
export ABC_CLOCK_PERIOD_IN_PS = 2500

# Platform RAM macros of the unit (TCM banks): their LEF and Liberty views. The flow places
# them with the platform's halo (MACRO_PLACE_HALO of the asap7 platform, left unchanged).
ifneq ($(strip $(OD_MACROS)),)
export ADDITIONAL_LEFS        = $(foreach m,$(OD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS        = $(foreach m,$(OD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
endif

# Slow corner (WC) for setup, fast corner (BC) for hold; both are reported after routing.
export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION       = $(if $(OD_UTILIZATION),$(OD_UTILIZATION),40)
export PLACE_DENSITY          = 0.55
# Hold is repaired (after the clock tree and after global routing) with a 12 ps margin, so that
# it survives detailed routing and extraction at the fast corner: the wires of the detailed
# route took up to 6 ps from the estimate of global routing (the ITCM's path into a macro's
# data input ended at -0.7 ps with a 5 ps margin; a zero margin left od_axi_slave at -1.3 ps);
# a 20 ps margin made the repair buffer most registers of od_axi_slave, up to the flow's buffer
# limit.
export HOLD_SLACK_MARGIN      = 12
# After the clock tree: the port delays move to the clock edge at the unit's registers (the
# virtual clocks of syn/pnr.sdc take the unit's register clock latency), then the step's setup
# and hold repair runs (syn/pnr_io_latency.tcl), in place of the flow's own repair before it.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(OD_ROOT)/syn/pnr_io_latency.tcl
# After the final report: worst slack per corner and unrouted nets, for syn/pnr_report.py.
export POST_FINAL_REPORT_TCL  = $(OD_ROOT)/syn/pnr_corners.tcl
# Units with macros: a fixed grid with the platform's halo (syn/pnr_macros.tcl).
ifneq ($(strip $(OD_MACROS)),)
export MACRO_PLACEMENT_TCL    = $(OD_ROOT)/syn/pnr_macros.tcl
endif
