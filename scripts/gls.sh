#!/usr/bin/env bash
# Gate-level simulation of itz_gnss and its RTL reference runs
#   scripts/gls.sh netlist [nickname] [netlist file]   synthesized top in Icarus, ASAP7 cells, macro models
#   scripts/gls.sh rtl [HIGH_DYNAMIC]                   RTL in Verilator, behavioral RAMs of rtl/lib
#   scripts/gls.sh rtl-icarus [HIGH_DYNAMIC]            RTL in Icarus, started from X
#   scripts/gls.sh map [HIGH_DYNAMIC]                   RTL in Icarus with syn/ram_map and the macro models
#   scripts/gls.sh units <unit>...                      RTL in Icarus with the netlists of make synth-unit
#   GLS_WATCH_X=1 scripts/gls.sh units <unit>...        the same, reporting every known-to-X change in the netlists
#   scripts/gls.sh units all                            every unit as its netlist
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
mode=${1:-netlist}
build=${BUILD:-build}
macros=(dv/gls/macros/itz_gls_ram_sp.v dv/gls/macros/itz_gls_ram_rf.v dv/gls/macros/fake*.v)
bench=(dv/gls/itz_gls_axi_sink.v dv/gls/tb_itz_gnss_gls.v)
defines=()
reset_cycles=${GLS_RESET_CYCLES:-1}

cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
cell_models=("$cells"/asap7sc7p5t_AO_RVT_TT_201020.v "$cells"/asap7sc7p5t_INVBUF_RVT_TT_201020.v
             "$cells"/asap7sc7p5t_OA_RVT_TT_201020.v "$cells"/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
             "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v)
if [ "$mode" = netlist ] || [ "$mode" = units ]; then
  for model in "${cell_models[@]}"; do
    if [ ! -f "$model" ]; then
      echo "FAIL gls $mode: cell model $model not found (FLOW_HOME=${FLOW_HOME:-unset})"
      exit 1
    fi
  done
fi

case "$mode" in
  netlist)
    nickname=${2:-itz_gnss_hd}
    netlist=${3:-}
    if [ -z "$netlist" ]; then
      # Take the stitched netlist of make synth, or that of a flat run
      base=$build/syn/$nickname/results/asap7/$nickname/base
      netlist=$(ls "$build/syn/$nickname/itz_gnss.v" "$base/1_synth.v" "$base/1_2_yosys.v" 2>/dev/null | head -1)
    fi
    if [ -z "$netlist" ] || [ ! -f "$netlist" ]; then
      echo "FAIL gls $nickname: no netlist (${netlist:-none in $build/syn/$nickname}), run make synth first"
      exit 1
    fi
    case "$nickname" in
      *terr*) high_dynamic=0 ;;
      *) high_dynamic=1 ;;
    esac
    sources=("${bench[@]}" "${macros[@]}" "${cell_models[@]}" "$netlist")
    defines=(-DITZ_GLS_NETLIST)
    ;;
  units)
    shift
    if [ $# -eq 0 ]; then
      echo "FAIL gls units: no unit named"
      exit 1
    fi
    nickname=units_$(IFS=_; echo "$*")
    [ "$1" = all ] && set -- fe rsmp code fft cacq facq trk loop sync meas host
    [ "${GLS_WATCH_X:-0}" = 1 ] && nickname=${nickname}_watch_x
    high_dynamic=1
    rtl=$(scripts/filelist.sh rtl/itz_gnss.f | grep -v '^rtl/lib/itz_ram_')
    netlists=()
    for unit in "$@"; do
      base=$build/syn/itz_$unit/results/asap7/itz_$unit/base
      unit_netlist=$(ls "$base/1_synth.v" "$base/1_2_yosys.v" 2>/dev/null | head -1)
      if [ -z "$unit_netlist" ]; then
        echo "FAIL gls $nickname: no netlist of itz_$unit in $base, run make synth-unit U=$unit first"
        exit 1
      fi
      if [ "${GLS_WATCH_X:-0}" = 1 ]; then
        mkdir -p "$build/gls/$nickname"
        watched=$build/gls/$nickname/itz_${unit}_watch_x.v
        if ! ${PYTHON:-python3} dv/gls/watch_x.py "$unit_netlist" "$watched"; then
          echo "FAIL gls $nickname: no watched copy of $unit_netlist"
          exit 1
        fi
        unit_netlist=$watched
      fi

      # Bind the netlist to the parameterized instance of the top (make synth-unit sets HIGH_DYNAMIC 1)
      mkdir -p "$build/gls/$nickname"
      wrapped=$build/gls/$nickname/itz_${unit}_gates.v
      if ! ${PYTHON:-python3} dv/gls/wrap_unit.py "$unit_netlist" "rtl/$unit/itz_$unit.v" "$wrapped" \
          HIGH_DYNAMIC=$high_dynamic; then
        echo "FAIL gls $nickname: no wrapper of $unit_netlist"
        exit 1
      fi
      netlists+=("$wrapped")
      rtl=$(echo "$rtl" | grep -v "^rtl/$unit/itz_$unit.v$")
    done
    sources=("${bench[@]}" "${macros[@]}" "${cell_models[@]}" syn/ram_map/itz_ram_1rw.v syn/ram_map/itz_ram_1r1w.v
             $rtl "${netlists[@]}")
    ;;
  rtl | rtl-icarus | map)
    high_dynamic=${2:-1}
    nickname=${mode}_hd$high_dynamic
    rtl=$(scripts/filelist.sh rtl/itz_gnss.f)
    if [ "$mode" = map ]; then
      rtl=$(echo "$rtl" | grep -v '^rtl/lib/itz_ram_')
      sources=("${bench[@]}" "${macros[@]}" syn/ram_map/itz_ram_1rw.v syn/ram_map/itz_ram_1r1w.v $rtl)
    else
      sources=("${bench[@]}" $rtl)
    fi
    ;;
  *)
    echo "FAIL gls: unknown mode $mode (netlist, units, rtl, rtl-icarus or map)"
    exit 1
    ;;
esac

work=$build/gls/$nickname
mkdir -p "$work"
log=$work/sim.log

# Model vectors of the search phase
echo "== gls $mode $nickname: search vectors from the model"
if ! ${PYTHON:-python3} dv/gls/gen_gls_vectors.py "$work/vectors" > "$work/vectors.log" 2>&1; then
  echo "FAIL gls $nickname: vector generation (see $work/vectors.log)"
  tail -20 "$work/vectors.log"
  exit 1
fi

# Compile
echo "== gls $mode $nickname: compiling ${sources[-1]}"
start=$(date +%s)
if [ "$mode" = rtl ]; then
  # Random initial values, as in every other RTL simulation of the project
  if ! /usr/bin/time -f "%M" -o "$work/compile.mem" verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style \
      -Irtl -O2 --x-assign unique --x-initial unique -GHIGH_DYNAMIC="$high_dynamic" \
      -GRESET_CYCLES="$reset_cycles" --top-module tb_itz_gnss_gls -Mdir "$work/obj" -j "${VERILATOR_JOBS:-2}" \
      "${sources[@]}" > "$work/compile.log" 2>&1; then
    echo "FAIL gls $nickname: compile (see $work/compile.log)"
    grep -m 20 "%Error" "$work/compile.log"
    exit 1
  fi
  simulator=("$work/obj/Vtb_itz_gnss_gls" +verilator+rand+reset+2)
elif ! /usr/bin/time -f "%M" -o "$work/compile.mem" iverilog -g2012 -Irtl "${defines[@]}" \
    -P tb_itz_gnss_gls.HIGH_DYNAMIC="$high_dynamic" -P tb_itz_gnss_gls.RESET_CYCLES="$reset_cycles" \
    -s tb_itz_gnss_gls -o "$work/sim.vvp" "${sources[@]}" > "$work/compile.log" 2>&1; then
  echo "FAIL gls $nickname: compile (see $work/compile.log)"
  grep -v "Timing checks are not supported\|ifnone with an edge" "$work/compile.log" | tail -20
  exit 1
else
  simulator=(vvp -n "$work/sim.vvp")
fi
compiled=$(date +%s)
echo "MEASURE gls_${nickname}_compile_s $((compiled - start))"
echo "MEASURE gls_${nickname}_compile_mb $(($(cat "$work/compile.mem") / 1024))"

# Run, with progress from the testbench
echo "== gls $mode $nickname: running"
/usr/bin/time -f "%M" -o "$work/sim.mem" "${simulator[@]}" +vectors="$work/vectors" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
finished=$(date +%s)
cycles=$(awk '/^MEASURE gls_cycles/ {print $3}' "$log")
echo "MEASURE gls_${nickname}_run_s $((finished - compiled))"
if [ "${GLS_WATCH_X:-0}" = 1 ]; then
  echo "MEASURE gls_${nickname}_x_changes $(grep -c '^WATCH_X' "$log")"
fi
echo "MEASURE gls_${nickname}_run_mb $(($(cat "$work/sim.mem" 2>/dev/null || echo 0) / 1024))"
if [ -n "$cycles" ] && [ $((finished - compiled)) -gt 0 ]; then
  echo "MEASURE gls_${nickname}_cycles_per_s $((cycles / (finished - compiled)))"
fi
if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED' "$log" || grep -q 'ERROR' "$log"; then
  echo "FAIL gls $nickname (see $log)"
  exit 1
fi
echo "PASS gls $nickname"
