# OpenROAD-flow-scripts design config for mtoe_top on ASAP7
#
# MTOE_UNIT picks the module (mtoe_$(MTOE_UNIT)) and MTOE_SIZE picks full
# (32 sessions, 1,024 pages) or small (8 sessions, 256 pages).

ifeq ($(origin MTOE_HOME),undefined)
MTOE_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
MTOE_SIZE ?= full

MTOE_UNIT ?= top

export PLATFORM        = asap7
export DESIGN_NAME     = mtoe_$(MTOE_UNIT)
export DESIGN_NICKNAME = mtoe

# Sources
export VERILOG_FILES        = $(addprefix $(MTOE_HOME)/,$(shell cat $(MTOE_HOME)/rtl/mtoe_top.f))
export VERILOG_INCLUDE_DIRS = $(MTOE_HOME)/rtl
export VERILOG_DEFINES      = -D MTOE_USE_MACROS
export SDC_FILE             = $(MTOE_HOME)/syn/constraint.sdc

# Reduced size
# Each unit takes only the size parameters it declares.
MTOE_SMALL_SESSIONS = SESSIONS 8 SESSION_W 3
MTOE_SMALL_PAGES    = PAGES 256 PAGE_W 8

MTOE_SMALL_PARAMS_top       = $(MTOE_SMALL_SESSIONS) $(MTOE_SMALL_PAGES)
MTOE_SMALL_PARAMS_rtx_buf   = $(MTOE_SMALL_SESSIONS) $(MTOE_SMALL_PAGES)
MTOE_SMALL_PARAMS_regs      = $(MTOE_SMALL_SESSIONS) PAGE_W 8
MTOE_SMALL_PARAMS_tx_spec   = $(MTOE_SMALL_SESSIONS) PAGE_W 8
MTOE_SMALL_PARAMS_rx_parse  = SESSION_W 3
MTOE_SMALL_PARAMS_conn_mgr  = $(MTOE_SMALL_SESSIONS)
MTOE_SMALL_PARAMS_rx_lookup = $(MTOE_SMALL_SESSIONS)
MTOE_SMALL_PARAMS_rx_deliver = $(MTOE_SMALL_SESSIONS)
MTOE_SMALL_PARAMS_rx_tcp    = $(MTOE_SMALL_SESSIONS)
MTOE_SMALL_PARAMS_timers    = $(MTOE_SMALL_SESSIONS)
MTOE_SMALL_PARAMS_tx_tmpl   = $(MTOE_SMALL_SESSIONS)
MTOE_SMALL_PARAMS_tx_arb    = $(MTOE_SMALL_SESSIONS)
MTOE_SMALL_PARAMS_tx_frame  = $(MTOE_SMALL_SESSIONS)

export FLOW_VARIANT = $(MTOE_UNIT)_$(MTOE_SIZE)
ifeq ($(MTOE_SIZE),small)
export VERILOG_TOP_PARAMS = $(MTOE_SMALL_PARAMS_$(MTOE_UNIT))
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# FSM extraction is skipped because it enumerates every input combination
# of a state register, and the receive session select takes the 32-bit
# lookup match vector, so fsm_extract never finishes.
export SYNTH_ARGS        ?= -noabc -nofsm

# Unit hierarchy
# MTOE_HIER=1 keeps each unit of mtoe_top as its own module, so synthesis
# reports cells by unit. The names are the ones slang gives a module for its
# instance, and the high keep size stops every other module from being kept.
MTOE_UNITS = regs stats exc conn_mgr rx_parse rx_lookup rx_deliver rx_tcp \
             timers tx_spec rtx_buf tx_tmpl tx_arb tx_frame
ifeq ($(MTOE_HIER),1)
export SYNTH_HIERARCHICAL     = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_KEEP_MODULES     = $(foreach unit,$(MTOE_UNITS),mtoe_$(unit)$$mtoe_top.u_$(unit))
endif

# The platform's adder map places HAxp5 cells, which its own dont-use list
# excludes, so adders keep the flow's Kogge-Stone mapping instead.
export ADDER_MAP_FILE =

# RAM macros
MTOE_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 \
              fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(MTOE_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MTOE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The template RAM's two fakeram7_2048x39 macros are 166.6 um tall, more
# than the side of a core at 40 % utilisation of that unit, so it gets a
# lower figure.
MTOE_UTILIZATION_tx_tmpl = 20
# The buffer is nearly all RAM macros. At 30 % its die was 581 um across
# and its clock sinks 480 to 1,200 ps from the clock pin at WC, and at 50 %
# (447 um) the tree reaches the farthest macros about 80 ps sooner.
MTOE_UTILIZATION_rtx_buf = 50
# The frame engine's 5,003 ports need a die perimeter of more than 484 um,
# and a core at 40 % of its cells gives 347 um and at 20 % 484 um.
MTOE_UTILIZATION_tx_frame = 15
# The speculative controller's compares of every session leave too little
# routing room at 40 %, where the detailed router still had 14,681
# violations in its second pass, so it gets a lower figure.
MTOE_UTILIZATION_tx_spec = 30
export CORE_UTILIZATION  ?= $(or $(MTOE_UTILIZATION_$(MTOE_UNIT)),40)
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
# A halo of 2 um left the buffer's data macros 4 um apart, and the row cut
# around each macro leaves no sites in such a channel, so clock buffers could
# not be placed between them. Its 5 um halos leave channels of 10 um.
MTOE_HALO_rtx_buf = 5 5
export MACRO_PLACE_HALO   = $(or $(MTOE_HALO_$(MTOE_UNIT)),2 2)
export PLACE_DENSITY     ?= 0.60

# Clock tree
# The flow's clustering put up to four of the buffer's macro clock pins on
# one leaf buffer over 333 um, and that leaf wire took about 1.5 ns, so a
# cluster may only span 20 um, which no two of its macros are within. A
# cluster size of 1 leaves CTS with no macro sinks at all, and it then
# crashes writing the tree, so the size is 2. The clock pin is also fixed on
# an open stretch of the die edge, because the pin placer had put it
# between two data macros.
ifeq ($(MTOE_UNIT),rtx_buf)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                  -macro_clustering_size 2 -macro_clustering_max_diameter 20
export PRE_IO_PLACEMENT_TCL     = $(MTOE_HOME)/syn/clock_pin.tcl
export MTOE_CLOCK_PIN_CLEARANCE = 40
endif
# The pin placer put the session engine's clock pin near a corner, 150 um
# from the middle of the die, and the wire to the root buffer took 66 ps at
# WC. On the middle of a side the whole tree reaches the flops about 60 ps
# sooner, and with it the outputs that come from flops.
ifeq ($(MTOE_UNIT),rx_tcp)
export PRE_IO_PLACEMENT_TCL     = $(MTOE_HOME)/syn/clock_pin.tcl
export MTOE_CLOCK_PIN_CLEARANCE = 40
endif

# Timing repair after CTS
# The flow's repair step is skipped and rerun by syn/cts_repair.tcl with a
# buffer budget of this percentage of the instances, because hold at input
# ports that fan out to many flops takes more buffers than the default 20 %.
export SKIP_CTS_REPAIR_TIMING   = 1
export POST_CTS_TCL             = $(MTOE_HOME)/syn/cts_repair.tcl
export MTOE_HOLD_BUFFER_PERCENT = 100

# Hold margin
# BC hold from a flop into a RAM macro's write data can close at zero in the
# repair after global routing and come out short after detailed routing
# (0.1 ps in the timers, 17 ps in the session engine, 30.9 ps in the frame
# engine's IP ID register file), so the repairs of those units aim above
# zero.
MTOE_HOLD_MARGIN_timers   = 10
MTOE_HOLD_MARGIN_rx_tcp   = 30
MTOE_HOLD_MARGIN_tx_frame = 40
export HOLD_SLACK_MARGIN = $(or $(MTOE_HOLD_MARGIN_$(MTOE_UNIT)),0)
