# Team tool commands, included by the Makefile

SIM := poppy
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

# Simulate a file list: $(1) file list, $(2) top, $(3) seed, $(4) extra options
SIM_RUN = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(4)

# Read the whole design and refuse latches, loops, undriven and multiply driven nets
ELAB_RUN = $(SYNTH) lint --top $(2) --rules chip --no-latches -f $(1) $(3)
