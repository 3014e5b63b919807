# Team tool commands, included by the Makefile

SIM := poppy
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

# Threads of one simulation and of its build, all cores unless SIM_THREADS is set. The scheduler of
# the checks sets it to the cores that it gives the job.
SIM_THREAD_OPT = $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS))

# Simulate a file list: $(1) file list, $(2) top, $(3) seed, $(4) extra options
SIM_RUN = $(SIM) sim $(SIM_THREAD_OPT) -f $(1) --top $(2) --seed $(3) $(4)

# zlib's static archive, linked into the reference model
ZLIB_A := $(shell cc -print-file-name=libz.a)

# Simulate a file list whose C files form the reference model, with $(5) the shared library built
# from them. The simulator would compile the C files itself, but it links no archive into them, so
# they are left out of the list. The list carries the shell's process number, because several
# runs can share the build folder.
SIM_MODEL_RUN = mkdir -p $(BUILD_DIR)/model && grep -vE '\.c$$' $(1) >$(BUILD_DIR)/model/sv.$$$$.f && \
  { $(SIM) sim $(SIM_THREAD_OPT) -f $(BUILD_DIR)/model/sv.$$$$.f -sv_lib $(basename $(5)) \
  --top $(2) --seed $(3) $(4); status=$$?; rm -f $(BUILD_DIR)/model/sv.$$$$.f; exit $$status; }

# Read the design and refuse latches, loops, undriven and multiply driven nets,
# and every warning that elab_waivers.txt does not list
ELAB_WAIVERS ?= tools/elab_waivers.txt
ELAB_LOG = build/elab/$(ELAB_TOP).$(ELAB_BUILD).log

.PHONY: elab-one
elab-one:
	@mkdir -p build/elab
	@$(SYNTH) lint --top $(ELAB_TOP) --rules chip --no-latches -DGFT_SRAM_MACROS \
	  -DGFT_BUILD=$(ELAB_BUILD) --ours rtl/mem/gft_sram_macro_stubs.sv --empty-blackboxes \
	  -f build/elab/design.f >$(ELAB_LOG) 2>&1; status=$$?; \
	  bash tools/elab_filter.sh $(ELAB_WAIVERS) $(ELAB_LOG) || status=1; test $$status -eq 0

# Fail when a tool that the checks need is missing
TOOLS_NEEDED := $(SIM) $(SYNTH) verilator slang

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool >/dev/null || { echo "tools-check: $$tool missing"; exit 1; }; \
	done
	@echo "tools-check: all present"

# Synthesis of one unit or the top at the slow corner, with every SRAM macro library
PDK_ROOT ?= /opt/pdk
IHP_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_SLOW := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SRAM_SLOW := $(sort $(wildcard $(IHP_REF)/sg13g2_sram/lib/*_slow_1p08V_125C.lib))
IHP_LEFS := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SYNTH_TOP ?= gft_switch
SYNTH_SDC ?= syn/unit.sdc

# Clock period of synth-one in ns, handed to the constraints as CLOCK_PERIOD. A unit is
# synthesized at 10.0 to leave about 2.5 ns of the 12.5 ns cycle for the wires of the switch.
CLOCK_PERIOD ?= 12.5
SYNTH_ONE_THREADS ?= 2

.PHONY: synth-one
synth-one:
	@mkdir -p build/syn build/elab
	@grep -v '^#' rtl/gft.f | grep -v '^$$' | grep -v '_stubs.sv' >build/elab/design.f
	CLOCK_PERIOD=$(CLOCK_PERIOD) $(SYNTH) --top $(SYNTH_TOP) --lib $(STD_SLOW) $(addprefix --lib ,$(SRAM_SLOW)) \
	  $(addprefix --lef ,$(IHP_LEFS)) --sdc $(SYNTH_SDC) --same-polarity --threads $(SYNTH_ONE_THREADS) \
	  -DGFT_SRAM_MACROS -DGFT_BUILD=$(CFG) -o build/syn/$(SYNTH_TOP).v -f build/elab/design.f

# Whole switch at full size with the top constraints, one build a run
SYNTH_FULL_SDC ?= syn/gft.sdc
SYNTH_THREADS ?= 4
SYNTH_LOG = build/syn/gft_switch.$(CFG).log

# Have synthesis buffer every net to 16 or more register data pins. Left to layout, such nets (the
# time base's bits to the time registers among them) are timed as if they were already buffered.
SYNTH_FIGURES := pin_trees 16

.PHONY: synth
synth:
	@mkdir -p build/syn build/elab
	@grep -v '^#' rtl/gft.f | grep -v '^$$' | grep -v '_stubs.sv' >build/elab/design.f
	@echo "synth: gft_switch in $(CFG), log $(SYNTH_LOG)"
	@$(SYNTH) --top gft_switch --lib $(STD_SLOW) $(addprefix --lib ,$(SRAM_SLOW)) \
	  $(addprefix --lef ,$(IHP_LEFS)) --sdc $(SYNTH_FULL_SDC) --same-polarity --threads $(SYNTH_THREADS) \
	  --figures '$(SYNTH_FIGURES)' -DGFT_SRAM_MACROS -DGFT_BUILD=$(CFG) --stat build/syn/gft_switch.$(CFG).stat \
	  -o build/syn/gft_switch.$(CFG).v -f build/elab/design.f >$(SYNTH_LOG) 2>&1; \
	  bash tools/synth_report.sh $(SYNTH_LOG) $$?

# Start every flop of the design from a random two-state value
RANDOM_START = --two-state=random:$(1) --two-state-module gft_switch

# Equivalence of one unit's netlist with its RTL: the unit is synthesized with
# its stages kept, or NETLIST (and its stages folder HINTS) is proved instead
NETLIST ?=
HINTS ?=
EQ_UNITS ?= gft_irq_ctrl gft_apb_bridge gft_crc32 gft_mac_rx gft_tx_fcs gft_mac_tx gft_ts_fifo \
  gft_timebase gft_seq_divider gft_gcl_scan gft_gcl_tracker gft_gcl_guard gft_gcl_commit \
  gft_cell_mgr gft_queue_mgr gft_regs_port gft_regs_gcl gft_rmon gft_gate_engine

.PHONY: equiv equiv-units
equiv:
	@test -n "$(U)" || { echo "usage: make equiv U=<unit> [CFG=<build>] [NETLIST=<netlist> [HINTS=<stages>]]"; exit 2; }
	@bash tools/eqcheck_unit.sh $(U) $(CFG) $(NETLIST) $(HINTS)

# Every unit of EQ_UNITS in turn, with a summary, failing if any one fails
equiv-units:
	@mkdir -p build/eq
	@fails=0; for unit in $(EQ_UNITS); do \
	  bash tools/eqcheck_unit.sh $$unit $(CFG) >build/eq/$$unit.$(CFG).out 2>&1; \
	  status=$$?; tail -n 1 build/eq/$$unit.$(CFG).out; \
	  test $$status -eq 0 || fails=$$((fails + 1)); \
	done; echo "equiv: $$fails of $(words $(EQ_UNITS)) units failed in $(CFG)"; test $$fails -eq 0

# One top-level test on the synthesized netlist of make synth, from unknown values
GLS_TEST ?= acceptance
GLS_NETLIST ?= build/syn/gft_switch.$(CFG).v

.PHONY: gls
gls:
	@bash tools/gls.sh $(CFG) $(GLS_TEST) $(SEED) $(GLS_NETLIST)

# A planted fault in a copy of a unit's netlist must be found
.PHONY: equiv-fault
equiv-fault:
	@test -n "$(U)" || { echo "usage: make equiv-fault U=<unit> [CFG=<build>]"; exit 2; }
	@bash tools/eqcheck_fault.sh $(U) $(CFG)

# Whole switch as make synth, with the latest paths (synth-paths) or with the
# cells grouped into their units after a flat optimization (synth-units)
.PHONY: synth-paths synth-units
synth-paths synth-units:
	@mkdir -p build/syn build/elab
	@grep -v '^#' rtl/gft.f | grep -v '^$$' | grep -v '_stubs.sv' >build/elab/design.f
	@echo "$@: gft_switch in $(CFG), reports in build/syn"
	@$(SYNTH) tools/synth_paths.tcl $(CFG) build/syn $(SYNTH_THREADS) \
	  $(if $(filter synth-units,$@),1,0) $(STD_SLOW) $(SRAM_SLOW) \
	  >build/syn/gft_switch.$(CFG).$@.log 2>&1 || { tail -n 20 build/syn/gft_switch.$(CFG).$@.log; \
	  echo "$@: synthesis failed"; exit 1; }
	@grep -E '^Note: \[FLOW-04[06]\]' build/syn/gft_switch.$(CFG).$@.log | sed 's/^Note: \[FLOW-04[06]\] /$@: /'
	@$(if $(filter synth-units,$@),python3 tools/synth_units.py build/syn/gft_switch.$(CFG).units.stat gft_switch)
