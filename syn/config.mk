# WDW_BLOCK picks the module: top, a unit (wdw_<unit>), ram_sp or ram_1r1w
WDW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
WDW_BLOCK ?= top

export PLATFORM = asap7
export DESIGN_NAME = wdw_$(WDW_BLOCK)
export DESIGN_NICKNAME = $(WDW_BLOCK)

# A unit past the 40,000 cells that one layout takes is laid out at a reduced size or in parts.
# Such a block names its module and the parameters that set its size.
WDW_PART_spill_aes_back = spill_aes_rounds FIRST_ROUND=8 LAST_ROUND=14
WDW_PART_seq_reduced = seq SEGS=1
# fetch has 108,576 cells with all 64 queues and 40,004 with 16, so it is laid out with eight
WDW_PART_fetch_reduced = fetch QUEUES=8
# fwd keeps the accumulators of all 129 channels in flops, so it is laid out as one 15-row unit
WDW_PART_fwd_reduced = fwd UNITS=1 CHANNELS=15
# Each queue of the register unit adds about 1,400 cells and 246 ports, so its block keeps 12 of
# the 64 queues (25,462 cells and 3,561 ports) to leave die edge for the pins.
WDW_PART_csr_reduced = csr QUEUES=12

WDW_PART := $(WDW_PART_$(WDW_BLOCK))
ifneq ($(WDW_PART),)
  export DESIGN_NAME = wdw_$(firstword $(WDW_PART))
  export VERILOG_TOP_PARAMS = $(subst =, ,$(wordlist 2,$(words $(WDW_PART)),$(WDW_PART)))
endif

# file lists
wdw_list = $(abspath $(addprefix $(dir $(1)),$(shell sed -e 's://.*::' $(1))))
WDW_SHARED := $(filter-out %/wdw_top.sv,$(addprefix $(WDW_ROOT)/,$(shell sed -e 's://.*::' -e '/^ *-/d' $(WDW_ROOT)/rtl/wdw.f)))
WDW_UNIT_LISTS := $(addprefix $(WDW_ROOT)/,$(shell sed -n 's:^ *-F *::p' $(WDW_ROOT)/rtl/wdw.f))

# The spill blocks are mostly XOR and AND networks, which ABC's delay script maps to 29 % more
# cells than its area script (40,701 against 31,461 for half the AES pipeline) for a setup slack
# within 20 ps of each other, so they are mapped for area.
ifneq ($(filter spill spill_%,$(WDW_BLOCK)),)
  export ABC_AREA = 1
endif

# a unit reads every unit list because some units use another's package or submodule
WDW_FILES := $(WDW_SHARED) $(foreach list,$(WDW_UNIT_LISTS),$(call wdw_list,$(list)))
ifeq ($(WDW_BLOCK),top)
  WDW_FILES += $(WDW_ROOT)/rtl/wdw_top.sv
endif

export VERILOG_FILES = $(WDW_FILES)
export VERILOG_DEFINES = -D WDW_ASAP7_MACROS -D SYNTHESIS
export SDC_FILE = $(WDW_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# corners
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every step times the slow (WC) and fast (BC) corner in modes of their own, so that each corner
# has its own io_clock latency. CORNERS stays unset, because the corners of define_corners lose
# their constraints once modes are made, and report_metrics is skipped, because it stops on the
# first command that needs a -scene argument.
override PLATFORM_TCL = $(WDW_ROOT)/syn/libraries.tcl
export PLATFORM_TCL
export LAYER_PARASITICS_FILE = $(WDW_ROOT)/syn/corners.tcl
export SKIP_REPORT_METRICS = 1

# memory macros behind rtl/mem
WDW_MACROS = fakeram7_2048x39 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(WDW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(WDW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY_LB_ADDON = 0.20
export MACRO_PLACE_HALO = 2 2

# the lane's constant ROM macro is 167 um tall, more than the side of a square core at this
# utilization
ifeq ($(WDW_BLOCK),lane)
  export CORE_ASPECT_RATIO = 1.4
endif

# A ring segment has about 2,750 ports and 5,400 cells. At 40 % utilization its die edge holds
# fewer than 1,800 pin positions, so its core is sized for the pins.
ifeq ($(WDW_BLOCK),ring_seg)
  export CORE_UTILIZATION = 12
endif

# The whole ring has 10,605 ports, 3.9 times those of a segment for 4 times its cells, so its
# die edge must be 3.9 times as long and its core is sized at 3 %.
ifeq ($(WDW_BLOCK),ring)
  export CORE_UTILIZATION = 3
endif

# The spill controller has 1,494 ports for 3,555 cells, so its core is sized for the pins too.
ifeq ($(WDW_BLOCK),spill_ctrl)
  export CORE_UTILIZATION = 20
endif

# The scheduler reads head summaries and queue registers by queue, so its 1,404 ports need about
# 140 um of die edge at the default pin pitch. A core of its 55,600 cells and 16 register files at
# the common utilization has about 750 um, so it is sized for its cells like the other units.
# With 17 RAM macros and a 2 um halo the macro placer left a 1.1 um channel that the power grid
# could not strap (PDN-0179), so the scheduler's macros get a 4 um halo.
ifeq ($(WDW_BLOCK),sched)
  export CORE_UTILIZATION = 40
  export MACRO_PLACE_HALO = 4 4
endif

# The DMA unit's second layout missed fast-corner hold by 7.8 ps on register-file write data,
# because hold is repaired on parasitics estimated before detailed routing and the routed wires
# moved that path. Its hold repair therefore aims 25 ps above zero. With its spill write and
# restore read clients it still had about 333 DRC violations after the third pass of detailed
# routing at 40 % utilization, so its core is sized at 35 %.
ifeq ($(WDW_BLOCK),dma)
  export HOLD_SLACK_MARGIN = 25
  export CORE_UTILIZATION = 35
endif

# The GHASH multiplier's clock tree is about 30 ps faster at the fast corner once routed than the
# estimate that clock tree synthesis repairs hold against, so its hold repair aims 15 ps above zero.
ifeq ($(WDW_BLOCK),spill_ghash)
  export HOLD_SLACK_MARGIN = 15
endif

# The full design is synthesized bottom-up. Every unit is mapped on its own and the top level is
# read with the units as black boxes, so the 64 lanes share one lane netlist and memory stays
# bounded.
ifeq ($(WDW_BLOCK),top)
  export SYNTH_BLACKBOXES = $(addprefix wdw_,$(WDW_UNITS))
  export SYNTH_CANONICALIZE_TCL = $(WDW_ROOT)/syn/blackbox.tcl
endif
