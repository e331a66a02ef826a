DLP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= dlp_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources of the shipped build without the bound checkers
DLP_FILE_LIST ?= $(DLP_ROOT)/rtl/dlp_top.f
export VERILOG_FILES = $(addprefix $(DLP_ROOT)/,$(filter-out rtl/checkers/%,$(shell cat $(DLP_FILE_LIST))))
export VERILOG_TOP_PARAMS ?= LANES 384
export VERILOG_DEFINES = -D DLP_RAM_MACROS
export SDC_FILE = $(DLP_ROOT)/syn/constraints.sdc

# front end and mapping
# the flow passes this period to ABC and does not read it from the SDC
export ABC_CLOCK_PERIOD_IN_PS = 3125
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# the schedule and base-graph tables are read-only arrays that become logic, and the flow's
# memory check counts them too, so its limit is raised here and syn/report.py fails any array
# with a write port above 4,096 bits instead
export SYNTH_MEMORY_MAX_BITS = 65536

# units keep their own hierarchy so that cells are counted per unit and the reset
# synchronizer output can be named in the constraints
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_CANONICALIZE_TCL = $(DLP_ROOT)/syn/keep.tcl
export DLP_KEEP_UNITS ?= dlp_rst_sync dlp_regs dlp_jobq dlp_axi dlp_rrec dlp_rrec_ctb dlp_harq dlp_llrmem \
	dlp_sched dlp_shift dlp_cnu dlp_cnu_lane dlp_term dlp_out dlp_enc

# sub-modules cut out of a layout part, black boxes whose pins become ports of the part (keep.tcl)
export DLP_CUT_UNITS ?=
ifneq ($(strip $(DLP_CUT_UNITS)),)
export SYNTH_BLACKBOXES = $(DLP_CUT_UNITS)
endif

# timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# register file and SRAM macros
DLP_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
	fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(DLP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DLP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# layout of one unit (make pnr), with the same sources, macros and corners
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT ?= 100
export SKIP_LAST_GASP ?= 1
# hold is repaired to 15 ps above zero, because the extraction after detailed routing took up to
# 8.3 ps of hold slack off register-file inputs that the repairs had left just above zero
export HOLD_SLACK_MARGIN ?= 15
export PRE_CTS_TCL = $(DLP_ROOT)/syn/pnr_cts.tcl
export POST_FINAL_REPORT_TCL = $(DLP_ROOT)/syn/pnr_report.tcl
