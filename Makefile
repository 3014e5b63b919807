# Greenfield-TSN build

SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
SEED ?= 1
CFG ?= GftCfgDefault
CONFIGS := GftCfgDefault GftCfgSmall GftCfgLarge
TOP := gft_switch
RTL_F := rtl/gft.f

include tools/flow.mk

UNITS := $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/)))

.PHONY: all lint test elab unit unit-vl model clean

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

test:
	@bash scripts/run_tests.sh $(UNITS)

lint:
	@bash scripts/lint.sh $(CONFIGS)

elab:
	@bash scripts/elab.sh $(CONFIGS)

model:
	@bash scripts/model.sh

clean:
	rm -rf $(BUILD_DIR)
