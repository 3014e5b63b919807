# Unit layout settings

# DESIGN_NAME and SYNTH_NETLIST_FILES come from the make call
export PLATFORM = ihp-sg13g2
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))pnr.sdc

# Slow and fast corners
export CORNERS = slow fast

# SRAM macros that the netlist instantiates
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ohE '\bRM_IHPSG13_\w+' $(SYNTH_NETLIST_FILES)))
ifneq ($(SRAM_MACROS),)
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl
export MACRO_PLACE_HALO = 20 20
endif

# Give the packet memory's eight macros wider halos, because with 20 um the
# macro placer left too few tracks between them and global routing failed
ifeq ($(DESIGN_NAME),gft_pkt_mem)
export MACRO_PLACE_HALO = 40 40
endif

# Floorplan
export PLACE_DENSITY = 0.60

# Spread the FRER records more thinly, because their broadcasts to every
# record were routed around congestion and lost about 0.8 ns of setup
# slack between global and detailed routing
ifeq ($(DESIGN_NAME),gft_frer_records)
export PLACE_DENSITY = 0.50
endif
CELL_COUNT := $(shell grep -cE '^\s*sg13g2_\w+\s' $(SYNTH_NETLIST_FILES))
PIN_COUNT := $(shell perl -ne '$$n += /^\s*(?:input|output|inout)\s+\[(\d+):(\d+)\]/ ? abs($$1 - $$2) + 1 : /^\s*(?:input|output|inout)\s/ ? 1 : 0; last if /^endmodule/; END { print $$n + 0 }' $(SYNTH_NETLIST_FILES))

# Size the core by its cells at 40% utilization, with three exceptions. A
# unit below 300 cells gets a 120 um core, the least that the power ring fits
# in. A unit without macros and with more pins than such a core holds on its
# edges gets a square core with 0.25 um of side for every pin, because the
# pin placer fits about 1.1 pins in every um of die edge. The delay line gets
# a wide, low core, because its two 64 x 32 macros are 703 um wide and the
# square core of 40% utilization is only 535 um wide.
CELL_SIDE := $(shell echo $(CELL_COUNT) | awk '{ printf "%d", sqrt($$1 * 16 / 0.40) }')
PIN_SIDE := $(shell echo $(PIN_COUNT) | awk '{ printf "%d", $$1 * 0.25 + 1 }')
ifeq ($(DESIGN_NAME),gft_ct_delay)
export DIE_AREA = 0 0 840 340
export CORE_AREA = 20 20 820 320
else ifeq ($(shell test $(CELL_COUNT) -lt 300 && echo small),small)
export DIE_AREA = 0 0 160 160
export CORE_AREA = 20 20 140 140
else ifeq ($(SRAM_MACROS)$(shell test $(PIN_SIDE) -gt $(CELL_SIDE) && echo pins),pins)
export DIE_AREA := 0 0 $(shell expr $(PIN_SIDE) + 40) $(shell expr $(PIN_SIDE) + 40)
export CORE_AREA := 20 20 $(shell expr $(PIN_SIDE) + 20) $(shell expr $(PIN_SIDE) + 20)
else
export CORE_UTILIZATION = 40
endif

# Timing repair
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05

# Repair setup harder on FRER, whose layout missed the slow corner by
# 0.66 ns with the usual margin, and on its records, which missed by
# 0.57 ns once their rings followed the end queue. The cell manager keeps
# the usual margin, with which it missed by less than with this one.
ifneq ($(filter $(DESIGN_NAME),gft_frer gft_frer_records),)
export SETUP_SLACK_MARGIN = 0.4
endif

# Fill cells only, because decap cells break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1
