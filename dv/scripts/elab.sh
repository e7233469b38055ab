#!/bin/sh
# Elaborates one top level with Yosys (read_slang): hierarchy check, processes, netlist check
# (undriven, multiply driven, combinational loops: any warning fails) and no latch after
# proc. Then, on the flattened netlist split into single-bit nets, a structural check of the
# pipeline control: the input cone of the core's E1 stall, traced back to the flip-flops and
# RAMs, holds no adder, subtractor, magnitude compare or multiplier, and no input port of the
# top level (the stall is formed from registered state only). Usage: elab.sh TOP FILELIST BUILD_DIR. Writes
# BUILD_DIR/TOP.log and a cell report.
set -eu
top=$1
flist=$2
out=$3
mkdir -p "$out"
export TMPDIR=/tmp
yosys -q -l "$out/$top.log" -p "
  read_slang -I rtl/pkg -f $flist --top $top;
  hierarchy -check -top $top;
  proc;
  check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  tee -o $out/$top.stat stat;
  flatten;
  opt_clean -purge;
  splitnets;
  opt_clean;
  select -assert-count 1 w:*u_core.e1_stall;
  select -set stall_cone w:*u_core.e1_stall %ci*:-\$adff:-\$adffe:-\$dff:-\$dffe:-\$sdff:-\$sdffe:-\$sdffce:-\$aldff:-\$aldffe:-\$dffsr:-\$dffsre:-\$mem_v2:-\$memrd:-\$memrd_v2:-\$memwr:-\$memwr_v2;
  select -assert-none @stall_cone t:\$add t:\$sub t:\$alu t:\$lt t:\$le t:\$ge t:\$gt t:\$mul %u %u %u %u %u %u %u %i;
  select -assert-none @stall_cone i:* %i
"
echo "elab $top: no latches, check clean, E1 stall from registered state (report $out/$top.stat)"
