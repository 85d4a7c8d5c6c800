#!/usr/bin/env bash
# Lay out units on ASAP7 and check routing and timing at both corners (unit names)
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
units=${*:-meas rsmp fe code sync}
status=0

check_unit() {
  local unit=$1
  local design=itz_$unit
  local build=${BUILD:-build}
  [[ $build = /* ]] || build=$(pwd)/$build
  local work=$build/pnr/$design
  local flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(pwd)/syn/config.mk"
              DESIGN_NAME="$design" DESIGN_NICKNAME="$design" SYN_FILELIST="rtl/$unit/$unit.f"
              VERILOG_TOP_PARAMS="" WORK_HOME="$work")
  local results=$work/results/asap7/$design/base
  local fail=0
  mkdir -p "$work"

  # Run synthesis through detailed routing
  echo "== pnr: $design from rtl/$unit/$unit.f"
  local start=$(date +%s)
  /usr/bin/time -v -o "$work/time.txt" "${flow[@]}" synth floorplan place cts route > "$work/pnr.log" 2>&1
  local rc=$?
  echo "MEASURE ${design}_pnr_wall_s $(( $(date +%s) - start ))"
  local peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$work/time.txt")
  echo "MEASURE ${design}_pnr_peak_mb $([ -n "$peak_kb" ] && echo $(( peak_kb / 1024 )) || echo unknown)"
  if [ $rc -ne 0 ] || [ ! -f "$results/5_route.odb" ]; then
    echo "FAIL pnr $design: flow stopped (see $work/pnr.log)"
    tail -20 "$work/pnr.log"
    return 1
  fi

  # Count unrouted nets and extract parasitics
  local libs_wc=$("${flow[@]}" -s print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
  local libs_bc=$("${flow[@]}" -s print-BC_LIB_FILES 2>/dev/null | sed -n 's/^BC_LIB_FILES: //p')
  local rcx=$("${flow[@]}" -s print-RCX_RULES 2>/dev/null | sed -n 's/^RCX_RULES: //p')
  local spef=$work/5_route.spef
  CHECK=route LIB_FILES="$libs_wc" ODB=$results/5_route.odb SDC=$results/5_route.sdc SPEF=$spef \
    RCX_RULES=$rcx openroad -no_init -no_splash -exit syn/pnr_check.tcl > "$work/check_route.log" 2>&1
  local cells=$(awk '/^cells / {print $2}' "$work/check_route.log")
  local macros=$(awk '/^macros / {print $2}' "$work/check_route.log")
  local core=$(awk '/^core_area_um2 / {printf "%.0f", $2}' "$work/check_route.log")
  local unrouted=$(awk '/^unrouted_nets / {print $2}' "$work/check_route.log")
  local ports=$(awk '/^ports / {print $2}' "$work/check_route.log")
  local missing=$(awk '/^port_delays_missing / {print $2}' "$work/check_route.log")
  echo "MEASURE ${design}_cells ${cells:-none} and ${macros:-no} macros"
  echo "MEASURE ${design}_core_area_um2 ${core:-none}"

  # Every data port needs a minimum and a maximum delay, and every exception is listed
  echo "MEASURE ${design}_ports ${ports:-none}, ${missing:-unknown} port delays missing"
  if [ -z "$missing" ] || [ "$missing" -ne 0 ]; then
    echo "FAIL pnr $design: ports without a minimum or maximum delay (see $work/check_route.log)"
    fail=1
  fi
  awk '/^set_(false_path|multicycle_path|max_delay|min_delay|disable_timing)/ {on = 1; text = ""}
       on {cont = /\\$/; sub(/\\$/, ""); gsub(/ +/, " "); text = text $0
           if (!cont) {print "   exception: " text; on = 0}}' "$spef.sdc" 2>/dev/null
  if [ -z "$unrouted" ] || [ ! -s "$spef" ]; then
    echo "FAIL pnr $design: no net count or no parasitics (see $work/check_route.log)"
    fail=1
  elif [ "$unrouted" -ne 0 ]; then
    echo "MEASURE ${design}_routed no ($unrouted unrouted nets)"
    echo "FAIL pnr $design: $unrouted nets without wires"
    fail=1
  else
    echo "MEASURE ${design}_routed yes (0 unrouted nets)"
  fi

  # Read the violation count of the last router iteration
  local drc=$(grep -oE 'Number of violations = [0-9]+' "$work/logs/asap7/$design/base/5_2_route.log" \
                | tail -1 | grep -oE '[0-9]+$')
  echo "MEASURE ${design}_drc ${drc:-none}"
  if [ -z "$drc" ]; then
    echo "FAIL pnr $design: no router violation count in 5_2_route.log"
    fail=1
  elif [ "$drc" -ne 0 ]; then
    echo "FAIL pnr $design: $drc router DRC violations"
    fail=1
  fi

  # Time both corners with the extracted parasitics
  local corner libs log setup hold
  for corner in WC BC; do
    [ $corner = WC ] && libs=$libs_wc || libs=$libs_bc
    log=$work/sta_$corner.log
    CHECK=time LIB_FILES="$libs" ODB=$results/5_route.odb SDC=$results/5_route.sdc SPEF=$spef \
      openroad -no_init -no_splash -exit syn/pnr_check.tcl > "$log" 2>&1
    setup=$(awk '/^setup_wns / {printf "%.1f", $2 * 1e12}' "$log")
    hold=$(awk '/^hold_wns / {printf "%.1f", $2 * 1e12}' "$log")
    echo "MEASURE ${design}_${corner}_setup_slack_ps ${setup:-none}"
    echo "MEASURE ${design}_${corner}_hold_slack_ps ${hold:-none}"
    if [ -z "$libs" ] || [ -z "$setup" ] || [ -z "$hold" ]; then
      echo "FAIL pnr $design $corner: no libraries or no slack in $log"
      fail=1
      continue
    fi
    if awk -v s="$setup" -v h="$hold" 'BEGIN {exit !(s < 0 || h < 0 || s ~ /^-/ || h ~ /^-/)}'; then
      echo "FAIL pnr $design $corner: negative slack (paths in $log)"
      grep -m 10 'VIOLATED' "$log" | sed 's/^/   /'
      fail=1
    fi
  done
  [ $fail -eq 0 ] && echo "PASS pnr $design"
  return $fail
}

# Lay out one unit at a time to bound memory
for unit in $units; do
  check_unit "$unit" || status=1
done
exit $status
