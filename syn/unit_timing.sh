#!/bin/sh
# Synthesis and timing of one unit on its own (indicative: no placement, no wires).
#   sh syn/unit_timing.sh TOP OUTDIR FILE...
# Yosys (read_slang, synth -flatten, dfflibmap and abc -D 2500 on the ASAP7 RVT slow-corner
# libraries), then OpenROAD: a 2500 ps clock on clk_i, inputs and outputs at 0 ps, high-fanout
# nets buffered (repair_design, fanout 16, before placement), report_checks -path_delay max.
# Needs $FLOW_HOME (the OpenROAD flow with ASAP7).
set -e
top=$1
out=$2
shift 2
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"
libs=""
for l in AO INVBUF OA SIMPLE; do
  gunzip -c "$lib/asap7sc7p5t_${l}_RVT_SS_nldm_"*.lib.gz > "$out/$l.lib"
  libs="$libs $out/$l.lib"
done
cp "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/SEQ.lib" 2>/dev/null ||
  gunzip -c "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_"*.lib* > "$out/SEQ.lib"
libs="$libs $out/SEQ.lib"
abclibs=""
for l in $libs; do abclibs="$abclibs -liberty $l"; done
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -p "read_slang -Irtl/pkg $*; \
  synth -top $top -flatten; dfflibmap -liberty $out/SEQ.lib; \
  abc -D 2500 $abclibs; opt_clean; stat $abclibs; write_verilog -noattr $out/$top.v" \
  > /dev/null
lef=$FLOW_HOME/platforms/asap7/lef
cat > "$out/sta.tcl" <<TCL
read_lef $lef/asap7_tech_1x_201209.lef
read_lef $lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach l {$libs} { read_liberty \$l }
read_verilog $out/$top.v
link_design $top
create_clock -name clk -period 2500 [get_ports clk_i]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay 0 -clock clk [all_outputs]
set_max_fanout 16 [current_design]
repair_design -pre_placement
report_checks -path_delay max -format full -fields {fanout}
report_wns
exit
TCL
openroad -no_init -exit "$out/sta.tcl" > "$out/sta.log" 2>&1
grep -E "slack|wns" "$out/sta.log"
