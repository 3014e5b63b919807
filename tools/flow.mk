# Team tool commands, included by the Makefile

SIM := poppy
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

# Simulate a file list: $(1) file list, $(2) top, $(3) seed, $(4) extra options
SIM_RUN = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# Read the design and refuse latches, loops, undriven and multiply driven nets
.PHONY: elab-one
elab-one:
	@$(SYNTH) lint --top $(ELAB_TOP) --rules chip --no-latches -DGFT_SRAM_MACROS \
	  -DGFT_BUILD=$(ELAB_BUILD) --ours rtl/mem/gft_sram_macro_stubs.sv --empty-blackboxes \
	  -f build/elab/design.f 2>&1 | grep -v '^Note: \[BASE-008\]' ; test $${PIPESTATUS[0]} -eq 0

# Fail when a tool that the checks need is missing
TOOLS_NEEDED := $(SIM) $(SYNTH) verilator slang

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool >/dev/null || { echo "tools-check: $$tool missing"; exit 1; }; \
	done
	@echo "tools-check: all present"
