# Rillet-L2 on ASAP7 for OpenROAD-flow-scripts

ifeq ($(RL_ROOT),)
  $(error RL_ROOT must name the repository root)
endif

# Design
export PLATFORM        = asap7
export DESIGN_NAME    ?= rl_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

RL_FILE_LIST ?= $(RL_ROOT)/rtl/rl.f
RL_SOURCES    = $(shell grep -v '^[[:space:]]*\(#\|$$\)' $(RL_FILE_LIST))

export VERILOG_FILES   = $(addprefix $(RL_ROOT)/,$(RL_SOURCES))
# RL_SIZE names a reduced size set of rl_pkg (RL_LAYOUT), empty for the product
RL_SIZE ?=

export VERILOG_DEFINES = -D SYNTHESIS $(if $(RL_SIZE),-D $(RL_SIZE))
export SDC_FILE        = $(RL_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
RL_MACROS = fakeram7_256x256 fakeram_256x128 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(RL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Layout
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
export PLACE_DENSITY    ?= 0.60

# Core size
# rl_l2_pipe_front has 3,865 ports for about 280 um2 of cells. The pin placer
# needs 371 um of die perimeter for them at its spacing of two tracks, so this
# block gets a die sized for its ports instead of a utilization.
ifeq ($(DESIGN_NAME),rl_l2_pipe_front)
  export DIE_AREA  = 0 0 100 100
  export CORE_AREA = 1 1 99 99
  # Its cells are spread thin over that die, and its through path from the
  # replay descriptor to the issue ends 1 ps short at WC after routing, so
  # the timing repairs aim 30 ps past zero. The sign-off check stays at zero.
  export SETUP_SLACK_MARGIN = 30
# rl_scope failed global routing at 40 % with its ten parking table macros
# placed in two rows against the top and bottom edges, under dense ports and
# with pin edges 4 um apart. Its macros are placed by hand in a larger die.
else ifeq ($(DESIGN_NAME),rl_scope)
  export DIE_AREA  = 0 0 110 110
  export CORE_AREA = 1 1 109 109
  export MACRO_PLACEMENT_TCL = $(RL_ROOT)/syn/rl_scope_macros.tcl
# rl_l1_data failed global routing at 40 % with its four data macros placed
# automatically, each with 523 signal pins on one 84 um edge. Its macros are
# placed by hand in a die with a channel in front of every pin edge.
else ifeq ($(DESIGN_NAME),rl_l1_data)
  export DIE_AREA  = 0 0 130 210
  export CORE_AREA = 1 1 129 209
  export MACRO_PLACEMENT_TCL = $(RL_ROOT)/syn/rl_l1_data_macros.tcl
  # Its few cells drive 1,024 macro data pins straight from the fill stage's
  # seam, whose hold repair needs a buffer or two a pin
  export RL_MAX_BUFFER_PERCENT = 100
  # Those pins ended 1.3 ps short of hold at BC after routing, so the repair
  # aims 10 ps past zero. The sign-off check stays at zero.
  export HOLD_SLACK_MARGIN = 10
# rl_l2_pipe_stage failed global routing at 40 %, where its eleven tag array
# macros sat in two rows 3 um from the top and bottom edges and the 3,735
# ports could not get past the top left macro. Its macros are placed by hand
# in a larger die, away from the port edges.
else ifeq ($(DESIGN_NAME),rl_l2_pipe_stage)
  export DIE_AREA  = 0 0 110 110
  export CORE_AREA = 1 1 109 109
  export MACRO_PLACEMENT_TCL = $(RL_ROOT)/syn/rl_l2_pipe_stage_macros.tcl
# rl_l2_pipe_data had its macros placed along the bottom edge under the
# ports, one data column with its 523 pins 4 um from the back of the next.
# Its macros are placed by hand in the die the utilization gave it.
else ifeq ($(DESIGN_NAME),rl_l2_pipe_data)
  export DIE_AREA  = 0 0 205 205
  export CORE_AREA = 1 1 204 204
  export MACRO_PLACEMENT_TCL = $(RL_ROOT)/syn/rl_l2_pipe_data_macros.tcl
  # With the flow's clock tree options the registers in the channel between
  # the left edge and the data columns hung on branch buffers on the far side
  # of the columns, over 100 um away, and make pnr's clock tree report gave a
  # setup skew of 235.7 ps from a macro to one of them at WC. The seams count
  # from the clock at the block's earliest register, a data macro, so the
  # skew came off the seam outputs and had to be buffered into the seam
  # inputs for hold. The options below (leaf buffers derated to 30 % of
  # their largest load, clustering exponent 2, one static level) were picked
  # in trials of the clock tree step alone on the placed block, and with them
  # make pnr's clock tree report gives a skew of 97.4 ps after that step and
  # its finish report 229.9 ps. They build the macros' branch from BUFx2
  # buffers, whose slew breaks the library limit (see Known issues).
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
    -sink_buffer_max_cap_derate 0.3 -clustering_exponent 2 -num_static_layers 1
# rl_l1_fill has 2,272 ports, more than the 2,220 pin positions of the die
# that 40 % utilization gives it (55 um a side), so it gets a die sized for
# its ports.
else ifeq ($(DESIGN_NAME),rl_l1_fill)
  export DIE_AREA  = 0 0 70 70
  export CORE_AREA = 1 1 69 69
else
  export CORE_UTILIZATION ?= 40
endif

# rl_l1_lookup ended 1.1 ps short of hold at BC on the write data of its tag
# macro, whose clock pin the tree reaches 22 ps after the flops that drive it,
# because routing moved the path after the repair. Its hold repair aims 10 ps
# past zero. The sign-off check stays at zero.
ifeq ($(DESIGN_NAME),rl_l1_lookup)
  export HOLD_SLACK_MARGIN = 10
endif

# rl_l2_mshr ended 4.8 ps short of setup at WC on its path from the lookup
# address through the MSHR table's compare to o_lookup_mshr_hit, a path
# through two seams, so its timing repairs aim 30 ps past zero. The sign-off
# check stays at zero.
ifeq ($(DESIGN_NAME),rl_l2_mshr)
  export SETUP_SLACK_MARGIN = 30
endif

# The reset is timed from the floorplan on, set by make pnr (see the SDC)
export RL_RESET_TIMED ?= 0

# Figures of make pnr, written after the final report for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(RL_ROOT)/syn/pnr_figures.tcl
