#!/usr/bin/env bash
# Synthesize a block on ASAP7 and time the netlist (block name, file list, top parameters)
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
design=${1:-itz_gnss}
filelist=${2:-rtl/itz_gnss.f}
params=${3:-HIGH_DYNAMIC 1}
nickname=${4:-$design}
work=$(pwd)/${BUILD:-build}/syn/$nickname
flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(pwd)/syn/config.mk"
      DESIGN_NAME="$design" DESIGN_NICKNAME="$nickname" SYN_FILELIST="$filelist"
      VERILOG_TOP_PARAMS="$params" WORK_HOME="$work")
mkdir -p "$work"

# Synthesize (the flow skips this when the netlist is up to date)
echo "== synth: $design from $filelist ($params)"
start=$(date +%s)
if ! /usr/bin/time -v -o "$work/time.txt" "${flow[@]}" synth > "$work/synth.log" 2>&1; then
  echo "FAIL synth $design (see $work/synth.log)"
  tail -20 "$work/synth.log"
  exit 1
fi
echo "MEASURE ${nickname}_synth_wall_s $(( $(date +%s) - start ))"
peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$work/time.txt")
echo "MEASURE ${nickname}_synth_peak_mb $([ -n "$peak_kb" ] && echo $(( peak_kb / 1024 )) || echo unknown)"

# Report cells, area and macros
netlist=$(ls "$work"/results/asap7/"$nickname"/base/1_synth.v "$work"/results/asap7/"$nickname"/base/1_2_yosys.v 2>/dev/null | head -1)
stat=$work/reports/asap7/$nickname/base/synth_stat.txt
fail=0
if [ -z "$netlist" ] || [ ! -f "$stat" ]; then
  echo "FAIL synth $design: no netlist or no statistics report"
  exit 1
fi
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {n = $1} END {print n}' "$stat")
area=$(awk '/Chip area/ {a = $NF} END {print a}' "$stat")
macros=$(grep -cE '^ *fake(ram|regfile)7?_[0-9x]+ ' "$netlist")
if [ -z "$cells" ] || [ -z "$area" ]; then
  echo "FAIL synth $design: cell count or area not found in $stat"
  fail=1
fi
echo "MEASURE ${nickname}_cells $cells"
echo "MEASURE ${nickname}_area_um2 $area"
echo "MEASURE ${nickname}_macros $macros"
grep -oE 'fake(ram|regfile)7?_[0-9x]+' "$netlist" | sort | uniq -c | sed 's/^/   /'

# Time both corners
echo "== timing: $netlist"
for corner in WC BC; do
  libs=$("${flow[@]}" -s print-${corner}_LIB_FILES 2>/dev/null | sed -n "s/^${corner}_LIB_FILES: //p")
  log=$work/sta_$corner.log
  NETLIST=$netlist DESIGN_NAME=$design SDC_FILE=$(pwd)/syn/constraint.sdc LIB_FILES="$libs" \
    sta -no_init -exit syn/sta.tcl > "$log" 2>&1
  setup=$(awk '/^setup_wns/ {printf "%.0f", $2 * 1e12}' "$log")
  hold=$(awk '/^hold_wns/ {printf "%.0f", $2 * 1e12}' "$log")
  if [ -z "$libs" ] || [ -z "$setup" ] || [ -z "$hold" ]; then
    echo "FAIL timing $design $corner: no libraries or no slack in $log"
    fail=1
    continue
  fi
  echo "MEASURE ${nickname}_${corner}_setup_slack_ps $setup"
  echo "MEASURE ${nickname}_${corner}_hold_slack_ps $hold (ideal clock, before hold repair)"
  if [ "$corner" = WC ]; then
    echo "   ten worst setup endpoints at $corner (endpoint, required, arrival, slack in ps):"
    if ! awk '/^Endpoint +Delay/ {on = 1; next} on && /^-+$/ {next} on && NF == 0 {exit}
              on {print "   " $0; n++} n == 10 {exit} END {exit n == 0}' "$log"; then
      echo "FAIL timing $design: no endpoint table in $log"
      fail=1
    fi
    if [ "$setup" -lt 0 ]; then
      echo "FAIL timing $design: negative setup slack at the slow corner"
      fail=1
    fi
  fi
done
[ $fail -eq 0 ] && echo "PASS synth $nickname"
exit $fail
