# Place and route of the units, included by the Makefile

FLOW_HOME ?= /opt/orfs/flow
PNR_CFG ?= GftCfgSmall
PNR_CORES ?= 2
PNR_UNITS ?= $(shell grep -vE '^\s*(#|$$)' $(ROOT)/syn/pnr/units.txt)
PNR_JOBS ?= $(shell n=$$(( $$(nproc) / $(PNR_CORES) )); echo $$(( n > 0 ? n : 1 )))
PNR_DIR = $(BUILD_DIR)/pnr/$(U)
PNR_CONFIG := $(ROOT)/syn/pnr/config.mk
PNR_SDC := $(ROOT)/syn/pnr/pnr.sdc
PNR_DONT_USE := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

PNR_RESULTS = $(PNR_DIR)/flow/results/ihp-sg13g2/$(U)/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(U) \
  SYNTH_NETLIST_FILES=$(PNR_DIR)/in/$(U).v WORK_HOME=$(PNR_DIR)/flow \
  OPENROAD_EXE=$$(command -v $(PNR)) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report
ifeq ($(U),)
# Every unit of the list, PNR_JOBS at once, each proved equal to its RTL
pnr:
	@PNR_EQUIV=1 PNR_JOBS=$(PNR_JOBS) PNR_CORES=$(PNR_CORES) PNR_CFG=$(PNR_CFG) bash scripts/pnr_units.sh $(PNR_UNITS)
else
pnr:
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)/in
	@grep -v '^#' $(RTL_F) | grep -v '^$$' | grep -v '_stubs.sv' | sed 's#^#$(ROOT)/#' >$(PNR_DIR)/design.f
	@echo "pnr: synthesis of $(U) in $(PNR_CFG), log $(PNR_DIR)/synth.log"
	@$(SYNTH) --top $(U) --lib $(STD_SLOW) $(addprefix --lib ,$(SRAM_SLOW)) \
	  $(addprefix --lef ,$(IHP_LEFS)) $(addprefix --dont-use ,$(PNR_DONT_USE)) \
	  --sdc $(PNR_SDC) --same-polarity --threads $(PNR_CORES) --stages $(PNR_DIR)/in/stages \
	  -DGFT_SRAM_MACROS -DGFT_BUILD=$(PNR_CFG) -o $(PNR_DIR)/in/$(U).v \
	  -f $(PNR_DIR)/design.f >$(PNR_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/synth.log; echo "pnr: synthesis of $(U) failed"; exit 1; }
	@grep -E '^Note: \[FLOW-040\]' $(PNR_DIR)/synth.log | sed 's/^Note: \[FLOW-040\] /pnr: synthesis: /'
	@echo "pnr: layout of $(U) to finish, log $(PNR_DIR)/flow.log"
	@$(PNR_FLOW) finish >$(PNR_DIR)/flow.log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ]; then \
	    mkdir -p $(PNR_DIR)/final; \
	    cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/final/$(U).v; \
	    $(PNR_FLOW) run RUN_SCRIPT=$(ROOT)/syn/pnr/unit_report.tcl RUN_LOG_NAME_STEM=unit_report \
	      >$(PNR_DIR)/summary.log 2>&1 || status=$$?; \
	  fi; \
	  bash tools/pnr_report.sh $(U) $(PNR_DIR) $$status
endif

# Summarize a finished layout again
pnr-report:
	@test -n "$(U)" || { echo "usage: make pnr-report U=<unit>"; exit 2; }
	@$(PNR_FLOW) run RUN_SCRIPT=$(ROOT)/syn/pnr/unit_report.tcl RUN_LOG_NAME_STEM=unit_report \
	  >$(PNR_DIR)/summary.log 2>&1; bash tools/pnr_report.sh $(U) $(PNR_DIR) $$?
