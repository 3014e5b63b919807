#!/usr/bin/env bash
# smtbmc without the testbench and constraints dumps

# Drop the Verilog testbench and the constraints file of every trace. smtbmc reads each signal
# of each step back from the solver to write them, about a minute a trace in the FRER covers,
# and no check reads them. The witness and the trace file are kept.
args=()
while (($# > 0)); do
  case $1 in
    --dump-vlogtb | --dump-smtc) shift 2 ;;
    *)
      args+=("$1")
      shift
      ;;
  esac
done
exec yosys-smtbmc "${args[@]}"
