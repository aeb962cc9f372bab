# stock openroad flow on asap7, one unit per run: make place UNIT=bmx_seq
UNIT ?= bmx_seq
BMX_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
PLATFORM_LIB := $(FLOW_HOME)/platforms/asap7

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# attention units come from their own file list; bmx_att_axi is the shared
# AXI master at the attention engine's 128 read bursts
FILE_LIST = bmx.f
ifneq ($(filter bmx_att_%,$(UNIT)),)
FILE_LIST = bmx_att.f
endif
ifeq ($(UNIT),bmx_att_axi)
export DESIGN_NAME = bmx_axi
export VERILOG_TOP_PARAMS = RD_BURSTS_PER_ID 8
endif

export VERILOG_FILES = $(addprefix $(BMX_ROOT)/,$(shell cat $(BMX_ROOT)/rtl/$(FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(BMX_ROOT)/rtl/include
export VERILOG_DEFINES = -DBMX_ASAP7_MACROS
export SDC_FILE = $(BMX_ROOT)/syn/bmx.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_HIERARCHICAL = 1
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ram macros behind bmx_ram_sp and bmx_ram_1r1w
MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_LIB)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_LIB)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# hold is repaired to 20 ps after clock tree synthesis and global routing,
# because detailed routing moved one row unit path by 5 ps and left it at -3 ps
export HOLD_SLACK_MARGIN = 20

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# reduced sizes for layout: a 4 x 4 array and eight row units
ifeq ($(UNIT),bmx_array)
export VERILOG_TOP_PARAMS = ROWS 4 COLS 4
endif
ifeq ($(UNIT),bmx_racc)
export VERILOG_TOP_PARAMS = ROWS 8
endif

# the feeders' skew buffers (32 lanes x 256 bits) are written both along a
# lane and across all lanes, which no macro supports, so they stay flip-flops
ifneq ($(filter $(UNIT),bmx_spad bmx_top),)
export SYNTH_MEMORY_MAX_BITS = 8192
endif

# the value unit's sums of its 32 cells (32 x 152 bits) are register arrays
# that every cycle reads and writes in parallel, so they stay flip-flops
ifneq ($(filter $(UNIT),bmx_att_pv bmx_att_top),)
export SYNTH_MEMORY_MAX_BITS = 8192
endif

# the attention sequencer is small beside its 2,140 ports, which need a
# longer die edge than 40 % utilization gives
ifeq ($(UNIT),bmx_att_seq)
export CORE_UTILIZATION = 25
export PRE_CTS_TCL = $(BMX_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BMX_ROOT)/syn/hold_buffers.tcl
endif

# units made mostly of macros need room around them
ifneq ($(filter $(UNIT),bmx_spad bmx_racc bmx_row_acc bmx_epi bmx_axi),)
export CORE_UTILIZATION = 30
endif

# detailed routing of the host and the address generators needed 8 to 12 GB
# with thousands of violations at 40 %, from local congestion
ifneq ($(filter $(UNIT),bmx_agen bmx_host),)
export CORE_UTILIZATION = 30
endif

# full-size top for make synth: the repeated units come from their own runs
REPEATED_UNITS = bmx_mac_cell bmx_row_acc bmx_array_collect bmx_epi_convert bmx_epi_c_convert
ifeq ($(UNIT),bmx_top)
export SYNTH_BLACKBOXES = $(REPEATED_UNITS)
export SYNTH_MINIMUM_KEEP_SIZE =
endif
