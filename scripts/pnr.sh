#!/usr/bin/env bash
# Lay out units on ASAP7 and check routing and timing at both corners (unit names)
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
units=${*:-meas rsmp fe code sync trk fft}
status=0

check_unit() {
  local unit=$1
  local design=itz_$unit
  local build=${BUILD:-build}
  [[ $build = /* ]] || build=$(pwd)/$build
  local work=$build/pnr/$design

  # Units past 40,000 cells are laid out at the reduced sizes of syn/config.mk, the units it lists
  local reduced=0
  grep -q "^REDUCED_$design " syn/config.mk && reduced=1
  local flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(pwd)/syn/config.mk"
              DESIGN_NAME="$design" DESIGN_NICKNAME="$design" SYN_FILELIST="rtl/$unit/$unit.f"
              VERILOG_TOP_PARAMS="" WORK_HOME="$work" REDUCED=$reduced)
  local results=$work/results/asap7/$design/base
  local fail=0
  mkdir -p "$work"

  # Run synthesis through detailed routing (PNR_CHECK_ONLY=1 reads a finished layout again)
  echo "== pnr: $design from rtl/$unit/$unit.f$([ $reduced -eq 1 ] && echo ', reduced size')"
  local start=$(date +%s)
  local rc=0
  if [ "${PNR_CHECK_ONLY:-0}" != 1 ]; then
    /usr/bin/time -v -o "$work/time.txt" "${flow[@]}" synth floorplan place cts route > "$work/pnr.log" 2>&1
    rc=$?
    echo "MEASURE ${design}_pnr_wall_s $(( $(date +%s) - start ))"
  fi
  local peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$work/time.txt")
  echo "MEASURE ${design}_pnr_peak_mb $([ -n "$peak_kb" ] && echo $(( peak_kb / 1024 )) || echo unknown)"
  if [ $rc -ne 0 ] || [ ! -f "$results/5_route.odb" ]; then
    echo "FAIL pnr $design: flow stopped (see $work/pnr.log)"
    tail -20 "$work/pnr.log"
    return 1
  fi

  # Count unrouted nets and port delays, extract parasitics, time both corners
  local libs_wc=$("${flow[@]}" -s print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
  local libs_bc=$("${flow[@]}" -s print-BC_LIB_FILES 2>/dev/null | sed -n 's/^BC_LIB_FILES: //p')
  local rcx=$("${flow[@]}" -s print-RCX_RULES 2>/dev/null | sed -n 's/^RCX_RULES: //p')
  local check=(env ODB=$results/5_route.odb SDC=$results/5_route.sdc SPEF=$work/5_route.spef RCX_RULES=$rcx
               openroad -no_init -no_splash -exit syn/pnr_check.tcl)
  rm -f "$work"/route.rpt "$work"/time_WC.rpt "$work"/time_BC.rpt
  CHECK=route CORNER=WC LIB_FILES="$libs_wc" REPORT=$work/route.rpt "${check[@]}" > "$work/check_route.log" 2>&1
  CHECK=time CORNER=WC LIB_FILES="$libs_wc" REPORT=$work/time_WC.rpt "${check[@]}" > "$work/sta_WC.log" 2>&1
  CHECK=time CORNER=BC LIB_FILES="$libs_bc" REPORT=$work/time_BC.rpt "${check[@]}" > "$work/sta_BC.log" 2>&1

  # Read the reports
  python3 scripts/pnr_report.py "$work" "$design" || fail=1
  grep -m 10 'VIOLATED' "$work/sta_WC.log" "$work/sta_BC.log" | sed 's/^/   /'
  return $fail
}

# Lay out one unit at a time to bound memory
for unit in $units; do
  check_unit "$unit" || status=1
done
exit $status
