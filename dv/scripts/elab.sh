#!/bin/sh
# Elaborates one top level with Yosys (read_slang): hierarchy check, processes, netlist check
# (undriven, multiply driven, combinational loops: any warning fails) and no latch after
# proc. Usage: elab.sh TOP FILELIST BUILD_DIR. Writes BUILD_DIR/TOP.log and a cell report.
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
  tee -o $out/$top.stat stat
"
echo "elab $top: no latches, check clean (report $out/$top.stat)"
