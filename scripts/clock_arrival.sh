#!/usr/bin/env bash
# Clock arrival at the macros of a placed unit at both corners (work folder, design, stage)
set -u
cd "$(dirname "$0")/.."
work=$1
design=$2
stage=${3:-4_1_cts}
unit=${design#itz_}
out=${OUT:-$work}
mkdir -p "$out"
results=$work/results/asap7/$design/base
flow=(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(pwd)/syn/config.mk" DESIGN_NAME="$design"
      SYN_FILELIST="rtl/$unit/$unit.f" WORK_HOME="$work")
if [ ! -f "$results/$stage.odb" ]; then
  echo "FAIL clock_arrival $design: no $results/$stage.odb"
  exit 1
fi
sdc=$results/${stage/#4_1_cts/4_cts}.sdc
if [ ! -f "$sdc" ]; then
  echo "FAIL clock_arrival $design: no $sdc"
  exit 1
fi

# Time each corner with placement parasitics and propagated clocks
status=0
for corner in WC BC; do
  echo "== clock arrival: $design $stage $corner"
  libs=$("${flow[@]}" print-${corner}_LIB_FILES 2>/dev/null | sed -n "s/^${corner}_LIB_FILES: //p")
  rc=$("${flow[@]}" print-SET_RC_TCL 2>/dev/null | sed -n 's/^SET_RC_TCL: //p')
  env LIB_FILES="$libs" ODB="$results/$stage.odb" SDC="$sdc" SET_RC_TCL="$rc" CORNER=$corner \
    openroad -no_init -no_splash -exit syn/clock_arrival.tcl > "$out/arrival_$corner.log" 2>&1
  if ! grep -q '^slack ' "$out/arrival_$corner.log"; then
    echo "FAIL clock_arrival $design $corner: no slack line (see $out/arrival_$corner.log)"
    status=1
  fi
  if grep -q '^no_arrival ' "$out/arrival_$corner.log"; then
    echo "FAIL clock_arrival $design $corner: clock pins without an arrival"
    status=1
  fi
  grep -E '^(corner|arrival|macro_lag|no_arrival|slack) ' "$out/arrival_$corner.log"
done
exit $status
