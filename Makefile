# Greenfield-TSN build

SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
SEED ?= 1
CFG ?= GftCfgDefault
CONFIGS := GftCfgDefault GftCfgSmall GftCfgLarge
TOP := gft_switch
TOP_FILES ?= dv/top/files.f
RTL_F := rtl/gft.f

include tools/flow.mk
include tools/pnr.mk

UNITS := $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/)))

# Tools of the coverage and formal runs
TOOLS_NEEDED += verilator_coverage python3 sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla

.PHONY: all ci lint test elab unit unit-vl top top-vl model model-lib formal mutants mutant-proofs coverage test-times clean

all: lint test elab

# One unit test in the simulator
unit:
	@test -n "$(U)" || { echo "usage: make unit U=<unit>"; exit 2; }
	@echo "== unit $(U) seed $(SEED)"
	@$(call SIM_RUN,dv/unit/$(U)/files.f,tb_$(U),$(SEED),+define+GFT_BUILD=$(CFG))

# One unit test in Verilator
unit-vl:
	@test -n "$(U)" || { echo "usage: make unit-vl U=<unit>"; exit 2; }
	@mkdir -p $(BUILD_DIR)/vl/$(U)
	verilator --binary --assert -j 4 -Wno-fatal -Wno-lint -Wno-style -DGFT_BUILD=$(CFG) \
	  -Mdir $(BUILD_DIR)/vl/$(U) -f dv/unit/$(U)/files.f --top-module tb_$(U) -o tb >/dev/null
	$(BUILD_DIR)/vl/$(U)/tb +verilator+seed+$(SEED)

# Reference model of the top-level testbench, one shared library for every build and case
MODEL_C = $(shell grep -E '\.c$$' $(TOP_FILES))
MODEL_LIB := $(BUILD_DIR)/model/gft_model.so

model-lib: $(MODEL_LIB)

$(MODEL_LIB): $(TOP_FILES) $(MODEL_C) $(wildcard $(foreach dir,$(sort $(dir $(MODEL_C))),$(dir)*.h $(dir)*.inc) include/*.h)
	@mkdir -p $(@D)
	@cc -shared -fPIC -O2 -o $@.$$$$ $(MODEL_C) $(ZLIB_A) && mv -f $@.$$$$ $@

# One top-level test in the simulator. The captures go to a folder of the build and seed, because
# make test runs a case on several builds at once and a case can run with two seeds side by side.
top: $(MODEL_LIB)
	@test -n "$(TEST)" || { echo "usage: make top TEST=<test>"; exit 2; }
	@echo "== top $(TEST) seed $(SEED) build $(CFG)"
	@$(call SIM_MODEL_RUN,$(TOP_FILES),tb_top,$(SEED),+define+GFT_BUILD=$(CFG) +test=$(TEST) +seed=$(SEED) \
	  +outdir=$(BUILD_DIR)/verif/out/$(CFG).seed$(SEED) \
	  $(if $(filter random_%,$(TEST)),$(call RANDOM_START,$(SEED))),$(MODEL_LIB))

# One top-level test in Verilator
top-vl:
	@test -n "$(TEST)" || { echo "usage: make top-vl TEST=<test>"; exit 2; }
	@mkdir -p $(BUILD_DIR)/vl/top.$(CFG)
	verilator --binary --assert --timing -j 4 -Wno-fatal -Wno-lint -Wno-style -DGFT_BUILD=$(CFG) \
	  -LDFLAGS $(ZLIB_A) -Mdir $(BUILD_DIR)/vl/top.$(CFG) -f $(TOP_FILES) --top-module tb_top -o tb >/dev/null
	$(BUILD_DIR)/vl/top.$(CFG)/tb +verilator+seed+$(SEED) +seed=$(SEED) +test=$(TEST) \
	  +outdir=$(BUILD_DIR)/vl/out/$(CFG).seed$(SEED)

test:
	@bash scripts/run_tests.sh $(UNITS)

lint:
	@bash scripts/lint.sh $(CONFIGS)

elab:
	@bash scripts/elab.sh $(CONFIGS)

model:
	@bash scripts/model.sh

formal:
	@bash scripts/formal.sh

mutants:
	@python3 scripts/mutants.py run --jobs $${JOBS:-$$(nproc)} $(if $(MUTANTS),--ids $(MUTANTS))

# Equivalence proofs of surviving mutants, outside CI (dv/formal/eqy)
mutant-proofs:
	@python3 dv/formal/eqy/run.py

# Line and branch coverage of the top-level tests in Verilator, with the cover points
coverage:
	@bash scripts/coverage.sh

# Continuous integration: lint elab test mutants coverage formal in one schedule
ci:
	@bash scripts/ci.sh

# Rewrite the run times that order the jobs of the checks, from the processor times of their last runs
TIMES_FILES = $(wildcard $(addsuffix /times.txt,$(addprefix $(BUILD_DIR)/,test coverage formal lint mutants) build/elab))

test-times:
	@test -s $(BUILD_DIR)/test/times.txt -a -s $(BUILD_DIR)/coverage/times.txt || \
	  { echo "test-times: run make test and make coverage first"; exit 1; }
	@{ echo "# Processor seconds of the jobs of the checks in their last runs, written by make test-times."; \
	  echo "# Every target starts the longest chains of work first, and a job missing here gets the"; \
	  echo "# longest time of its target."; \
	  cat $(TIMES_FILES) | sort -k2,2nr -k1,1; } >dv/test_times.txt
	@echo "test-times: $$(grep -vc '^#' dv/test_times.txt) jobs in dv/test_times.txt"

clean:
	rm -rf $(BUILD_DIR)
