export PLATFORM = asap7

# make pnr lays out one unit at a time (PNR_TOP). The full design has about 810,000 cells, far past the
# 40,000 above which the specification allows layout unit by unit.
TOP ?= ht_top
export DESIGN_NAME = $(TOP)
export DESIGN_NICKNAME = $(TOP)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# the define selects the ICG cell inside the flow's OPENROAD_CLKGATE model
export VERILOG_DEFINES = -D OPENROAD_CLKGATE
HT_PKG ?= $(PROJECT_ROOT)/rtl/ht_pkg.sv
export VERILOG_FILES = $(HT_PKG) $(addprefix $(PROJECT_ROOT)/,$(filter-out rtl/ht_pkg.sv \
	$(foreach block,$(HT_BLOCK_NAMES),rtl/$(block).sv),$(shell cat $(PROJECT_ROOT)/rtl/ht.f)))
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc

# macros behind ht_ram_sp
RAM_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
	$(PLATFORM_DIR)/lef/fakeram_256x128.lef

# Hard blocks of a parent, as the path and name of each abstract. The parent is read without the
# source of its blocks, and slang takes each block from its slow-corner model. Read from source, a
# black box got every parameter, localparam and genvar of the block, which hierarchy -check rejects.
HT_BLOCKS ?=
export HT_BLOCK_NAMES = $(notdir $(HT_BLOCKS))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(HT_BLOCKS))
export ADDITIONAL_LIBS = $(RAM_LIBS) $(addsuffix _WC.lib,$(HT_BLOCKS))
export ADDITIONAL_GDS = $(addsuffix 6_final.gds,$(dir $(HT_BLOCKS)))

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(RAM_LIBS) $(addsuffix _WC.lib,$(HT_BLOCKS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(RAM_LIBS) $(addsuffix _BC.lib,$(HT_BLOCKS))

# A block keeps to M5, the top layer of its power grid, and leaves M6 and M7 to its parent, whose
# M6 stripes cross the block and reach its power pins. The ring of the parent's grid needs 2 um
# between core and die.
HT_BLOCK_UNIT ?= 0
ifeq ($(HT_BLOCK_UNIT),1)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif
ifneq ($(strip $(HT_BLOCKS)),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export CORE_MARGIN = 2
endif

# a 5 um halo stopped ht_ccecache in macro placement (MPL-0006), because its 84 um tall
# fakeram_256x128 then needs 94 um of a 92 um core; 2 um is also the halo of the PDN macro grid
export MACRO_PLACE_HALO = 2 2

# The macro placer of this flow reads no channel and keeps only the two halos between
# neighbouring macros. The die of a parent is sized with this channel, which older flows gave
# the macro placer under the same name. A channel of the two halos alone (4 um) gave ht_sclnode
# a 169 um die, on which the macro placer missed the placement density (MPL-0055) and global
# placement left more congestion than on the 183 um die of a 10 um channel.
export MACRO_PLACE_CHANNEL = 10 10
export GDS_ALLOW_EMPTY = fake.*

# utilization and density are not what keeps the router busy. Its first pass on ht_pmsort left
# 5,108 violations at 30 percent and 0.45 and 6,385 at 50 percent and 0.60, nearly all
# end-of-line and spacing on M2 and M3, with every pin reached, so the lower values stay.
export CORE_UTILIZATION_BASE = 30
export PLACE_DENSITY = 0.45

# die for the port bits and the blocks
# place_pins puts one pin on every second M4 or M5 track of the die edge, about 10 pins per
# micron of perimeter. After synthesis pnr/pin_die.tcl counts the port bits, and when the
# utilization die has fewer places than the bits plus 20 percent, it writes a larger square
# die to pin_die.mk in the build folder, so the utilization drops. The spare places let the
# pin placer keep a pin on the part of the edge nearest its cells. A parent always gets its
# die from pin_die.mk. Each block takes its own footprint with half the channel on every side,
# the parent's cells fill the rest at CORE_UTILIZATION_BASE, and the die grows further only
# for the port bits.
export PIN_SPARE = 20
export PIN_DIE_FILE = $(WORK_HOME)/pin_die.mk
-include $(PIN_DIE_FILE)
ifeq ($(PIN_DIE_AREA),)
export CORE_UTILIZATION = $(CORE_UTILIZATION_BASE)
else
export DIE_AREA = $(PIN_DIE_AREA)
export CORE_AREA = $(PIN_CORE_AREA)
endif

# hold is repaired to 50 ps. With no margin ht_bus met hold after global route and then missed it
# by up to 25.5 ps at the fakeram data pins (library hold 50 ps) with extracted parasitics.
export HOLD_SLACK_MARGIN = 50
