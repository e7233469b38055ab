#!/bin/sh
# Summary of make synth: area and cell count per unit from the synthesis statistics, and the
# worst setup slack of the core clock from the timing report. Fails when a file or a report
# section is missing or cannot be parsed. Usage: summary.sh SYNTH_STAT TIMING_REPORT
stat=$1
timing=$2
[ -s "$stat" ] || { echo "summary: missing $stat"; exit 1; }
[ -s "$timing" ] || { echo "summary: missing $timing"; exit 1; }
for s in "endpoints of the worst setup paths, core clock" "worst setup path, core clock" \
         "worst hold slack" "end"; do
  grep -q "^section: $s" "$timing" || { echo "summary: no section '$s' in $timing"; exit 1; }
done
echo "area (um^2) and cells per unit:"
awk '/^=== .* ===$/ { name = $2 }
     /^ +[0-9]+ +[0-9.E+]+ +cells$/ { cells[name] = $1 }
     /Chip area for module/ { gsub(/[\\'"'"':]/, "", $5); area[name] = $NF }
     /Chip area for top module/ { top = $NF }
     END { for (n in area) printf "  %-60s %10.1f %8d\n", n, area[n], cells[n];
           if (top == "") exit 1; printf "  %-60s %10.1f\n", "total (od_top)", top }' \
  "$stat" || { echo "summary: no total area in $stat"; exit 1; }
awk '/^=== design hierarchy ===$/ { h = 1 } h && /^ +[0-9]+ +[0-9.E+]+ +cells$/ { print "cells in total: " $1; found = 1; exit }
     END { if (!found) exit 1 }' "$stat" || { echo "summary: no cell total in $stat"; exit 1; }
slack=$(sed -n '/^section: worst setup path, core clock/,/^section:/p' "$timing" |
        awk '/slack \(/ { print $1; exit }')
[ -n "$slack" ] || { echo "summary: no core-clock slack in $timing"; exit 1; }
echo "worst setup slack, core clock, slow corner before placement: $slack ps"
