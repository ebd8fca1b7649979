#!/usr/bin/env bash
# Unit synthesis and layout through the OpenROAD flow
set -u
cd "$(dirname "$0")/.."
root=$(pwd)

mode=${1:?usage: syn/run.sh synth|report|summary|floorplan|pnr OUT [UNIT...|FOLDER...]}
out=$(realpath -m "${2:?output folder missing}")
shift 2
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow directory}"
if [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "$mode: FAILED, FLOW_HOME ($FLOW_HOME) holds no flow Makefile"
  exit 1
fi
export TMPDIR=/tmp
run_limit=${RUN_LIMIT:-3600}
mkdir -p "$out"

# Lay out the units past 40,000 cells at two ports per leaf and two planes
reduced_units=" bpsw_route bpsw_spine bpsw_leaf bpsw_buf bpsw_plsel "
unit_size() {
  if [[ "$mode" == pnr || "$mode" == floorplan ]] && [[ "$reduced_units" == *" $1 "* ]]; then
    echo 2
  else
    echo "${PORTS_PER_LEAF:-8}"
  fi
}

# Pick the parameters that the unit declares
unit_params() {
  local unit=$1 params="" size header
  size=$(unit_size "$unit")
  header=$(sed -n '/^module/,/^)/p' "rtl/$unit.sv")
  if grep -q "parameter int PORTS_PER_LEAF" <<<"$header"; then
    params+="PORTS_PER_LEAF $size "
  fi
  if grep -q "parameter int NUM_PLANES" <<<"$header"; then
    params+="NUM_PLANES $size "
  fi
  echo "${params% }"
}

# Name a layout folder after the unit and its size
layout_folder() {
  echo "$out/$1_p$(unit_size "$1")"
}

# Keep the hierarchy of the leaf, the buffer and plane selection through
# synthesis, so that ABC maps each kept module on its own and a repeated module
# with the same parameters (a buffer bank group) only once. Flat, the leaf
# reaches ABC as one graph of about 250,000 gates that does not map within the
# time limit, and the flat buffer and plane selection were still in mapping
# after 15 and 24 minutes.
hier_units=" bpsw_leaf bpsw_buf bpsw_plsel "
unit_hier() {
  [[ "$hier_units" == *" $1 "* ]] && echo 1 || echo 0
}

# Units, largest first, with the memory in GiB that one run may take
# Synthesis memory is the peak of the yosys run at full size. Layout memory
# grows with the cells of the layout size and peaks in detailed routing, where
# bpsw_cfg took 17.0 GB, bpsw_err 14.4 GB and bpsw_tx 14.6 GB at full size and
# bpsw_rx 8.6 GB.
synth_units=(bpsw_leaf bpsw_plsel bpsw_ordq bpsw_route bpsw_spine bpsw_tx bpsw_buf bpsw_cfg bpsw_err bpsw_rx)
pnr_units=(bpsw_spine bpsw_ordq bpsw_tx bpsw_cfg bpsw_plsel bpsw_err bpsw_leaf bpsw_buf bpsw_rx bpsw_route)
unit_memory() {
  if [[ "$mode" == pnr || "$mode" == floorplan ]]; then
    case $1 in
      bpsw_spine) echo 22 ;;
      bpsw_ordq | bpsw_cfg) echo 18 ;;
      bpsw_tx | bpsw_err) echo 16 ;;
      bpsw_plsel | bpsw_leaf | bpsw_buf) echo 10 ;;
      bpsw_rx) echo 9 ;;
      *) echo 4 ;;
    esac
  else
    case $1 in
      bpsw_leaf) echo 8 ;;
      bpsw_plsel | bpsw_ordq | bpsw_tx) echo 4 ;;
      *) echo 2 ;;
    esac
  fi
}

# Share the cores and the available memory between units run side by side
cores_per_unit=${NUM_CORES:-$([ "$mode" == pnr ] && echo 2 || echo 1)}
jobs=${JOBS:-$(($(nproc) / cores_per_unit))}
[ "$jobs" -ge 1 ] || jobs=1
memory=${MEMORY_GB:-$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)}

# Run one flow target for one unit
# The flow runs in a process group of its own under timeout, so its pid is kept
# for stopping the whole group when this script is interrupted.
flow() {
  local unit=$1 config=$2 target=$3 work=$4
  shift 4
  mkdir -p "$work"
  timeout -k 60 "$run_limit" make -C "$FLOW_HOME" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/$config" WORK_HOME="$work" \
    BPSW_UNIT="$unit" BPSW_PARAMS="$(unit_params "$unit")" \
    SYNTH_HIERARCHICAL="$(unit_hier "$unit")" \
    NUM_CORES="$cores_per_unit" "$@" "$target" >"$work/$target.log" 2>&1 &
  echo $! >"$work/flow.pid"
  wait $!
  local status=$?
  rm -f "$work/flow.pid"
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "$unit: $target stopped after the time limit of $run_limit s"
  fi
  return "$status"
}

# Locate the flow results of one unit
results_of() {
  echo "$1/results/asap7/$2/base"
}

# Synthesize, time and count the storage of one unit
synth_unit() {
  local unit=$1 work=$out/$1
  rm -rf "$work"
  mkdir -p "$work"
  if [ ! -f "rtl/$unit.f" ]; then
    echo "missing" >"$work/status"
    echo "synth: $unit has no file list, counted as failed"
    return 1
  fi
  echo "synth: $unit started $(date +%T)"
  if ! flow "$unit" synth.mk synth "$work"; then
    echo "failed" >"$work/status"
    echo "synth: $unit FAILED, see $work/synth.log"
    tail -5 "$work/synth.log"
    return 1
  fi
  report_unit "$unit"
}

# Time and count storage of one synthesized unit
report_unit() {
  local unit=$1 work=$out/$1
  if [ ! -f "$(results_of "$work" "$unit")/1_2_yosys.v" ]; then
    echo "synth: $unit has no netlist, counted as failed"
    mkdir -p "$work"
    echo "failed" >"$work/status"
    return 1
  fi
  # Time against the constraints as they stand, which may be newer than the netlist
  echo "synth: $unit timing"
  cp syn/bpsw.sdc "$(results_of "$work" "$unit")/1_2_yosys.sdc"
  flow "$unit" synth.mk run "$work" RUN_SCRIPT="$root/syn/sta.tcl"
  mv "$work/run.log" "$work/timing.rpt"
  if ! grep -q "^wns" "$work/timing.rpt" || ! grep -q "^boundary: done" "$work/timing.rpt"; then
    echo "failed" >"$work/status"
    echo "synth: $unit timing FAILED, see $work/timing.rpt"
    return 1
  fi
  grep "^wns" "$work/timing.rpt" | sed "s/^/synth: $unit /"

  echo "synth: $unit storage"
  local netlist
  netlist=$(results_of "$work" "$unit")/1_2_yosys.v
  if ! python3 syn/storage.py unit --unit "$unit" --params "$(unit_params "$unit")" \
    --netlist "$netlist" --work "$work" >"$work/storage.log" 2>&1; then
    echo "failed" >"$work/status"
    echo "synth: $unit storage count FAILED, see $work/storage.log"
    return 1
  fi
  echo "done" >"$work/status"
  echo "synth: $unit done $(date +%T)"
}

# Lay out one unit for the floorplan only
floorplan_unit() {
  local unit=$1
  echo "floorplan: $unit ($(unit_params "$unit")) started $(date +%T)"
  if ! flow "$unit" pnr.mk floorplan "$(layout_folder "$unit")"; then
    echo "floorplan: $unit FAILED, see $(layout_folder "$unit")/floorplan.log"
    return 1
  fi
  echo "floorplan: $unit done $(date +%T)"
}

# Lay out one unit and check it against the sign-off rules
pnr_unit() {
  local unit=$1 work
  work=$(layout_folder "$unit")
  if [ ! -f "rtl/$unit.f" ]; then
    echo "pnr: $unit has no file list, counted as failed"
    return 1
  fi
  echo "pnr: $unit ($(unit_params "$unit")) started $(date +%T)"
  rm -f "$work/signoff.rpt"
  if ! flow "$unit" pnr.mk finish "$work"; then
    echo "pnr: $unit FAILED in the flow, see $work/finish.log"
    tail -5 "$work/finish.log"
    return 1
  fi
  flow "$unit" pnr.mk run "$work" RUN_SCRIPT="$root/syn/signoff.tcl"
  mv "$work/run.log" "$work/signoff.rpt"
  grep "^signoff: " "$work/signoff.rpt"
  if ! grep -q "^signoff: pass" "$work/signoff.rpt"; then
    echo "pnr: $unit FAILED sign-off, see $work/signoff.rpt"
    return 1
  fi
  echo "pnr: $unit passed $(date +%T)"
}

# Log of one unit's run
unit_log() {
  case $mode in
    pnr | floorplan) echo "$(layout_folder "$1").$mode.log" ;;
    *) echo "$out/$1.$mode.log" ;;
  esac
}

# Stop the flow of every unit still running
declare -A running=()
stop_units() {
  local pid unit work
  for pid in "${!running[@]}"; do
    unit=${running[$pid]}
    for work in "$out/$unit" "$(layout_folder "$unit")"; do
      [ -f "$work/flow.pid" ] && kill -- -"$(cat "$work/flow.pid")" 2>/dev/null
    done
    kill "$pid" 2>/dev/null
  done
}
trap 'echo "$mode: interrupted, stopping the units"; stop_units; exit 130' INT TERM

# Run one step for many units side by side, largest first
# A unit starts when a job slot is free and its memory fits beside the units
# running, and any unit starts when nothing else runs. Each unit's output goes
# to its own log, and a line is printed as it starts and ends.
passed=()
failed=()
run_units() {
  local step=$1 unit pid status need used=0 start ended=passed
  shift
  # The summary judges a synthesized unit's slack and count
  [[ "$mode" == synth || "$mode" == report ]] && ended="ended"
  local pending=("$@")
  declare -A need_of=() start_of=()
  echo "$mode: ${#pending[@]} units, up to $jobs at a time with $cores_per_unit cores each and $memory GiB, started $(date +%T)"
  while [ "${#pending[@]}" -gt 0 ] || [ "${#running[@]}" -gt 0 ]; do
    # Start every pending unit that fits
    local waiting=()
    for unit in "${pending[@]}"; do
      need=$(unit_memory "$unit")
      if [ "${#running[@]}" -lt "$jobs" ] &&
        { [ "${#running[@]}" -eq 0 ] || [ $((used + need)) -le "$memory" ]; }; then
        "$step" "$unit" >"$(unit_log "$unit")" 2>&1 &
        running[$!]=$unit
        need_of[$unit]=$need
        start_of[$unit]=$SECONDS
        used=$((used + need))
        echo "$mode: $unit started $(date +%T), log $(unit_log "$unit")"
      else
        waiting+=("$unit")
      fi
    done
    pending=("${waiting[@]}")

    # Wait for the next unit to end
    wait -n -p pid "${!running[@]}"
    status=$?
    unit=${running[$pid]}
    unset "running[$pid]"
    used=$((used - need_of[$unit]))
    start=${start_of[$unit]}
    if [ "$status" -eq 0 ]; then
      passed+=("$unit")
      echo "$mode: $unit $ended after $(((SECONDS - start) / 60)) min"
    else
      failed+=("$unit")
      echo "$mode: $unit FAILED after $(((SECONDS - start) / 60)) min, see $(unit_log "$unit")"
    fi
  done
}

# Keep the order of the list above for the units asked for
pick_units() {
  local -n all=$1
  shift
  [ $# -eq 0 ] && return
  local unit chosen=() asked=" $* "
  for unit in "${all[@]}"; do
    [[ "$asked" == *" $unit "* ]] && chosen+=("$unit")
  done
  for unit in "$@"; do
    [[ " ${all[*]} " == *" $unit "* ]] || chosen+=("$unit")
  done
  all=("${chosen[@]}")
}

case $mode in
  synth | report)
    pick_units synth_units "$@"
    run_units "${mode}_unit" "${synth_units[@]}"
    # The summary fails a unit that did not end with a timed netlist and a count
    python3 syn/storage.py summary --work "$out"
    ;;
  summary)
    # Further folders fill in the units that the first one lacks
    works=(--work "$out")
    for extra in "$@"; do
      works+=(--work "$(realpath -m "$extra")")
    done
    python3 syn/storage.py summary "${works[@]}"
    ;;
  floorplan)
    pick_units pnr_units "$@"
    run_units floorplan_unit "${pnr_units[@]}"
    echo "floorplan: ${#passed[@]} passed, ${#failed[@]} failed"
    [ "${#failed[@]}" -eq 0 ]
    ;;
  pnr)
    pick_units pnr_units "$@"
    run_limit=${RUN_LIMIT:-14400}
    run_units pnr_unit "${pnr_units[@]}"

    # Print the sign-off figures of every unit
    for unit in "${pnr_units[@]}"; do
      report=$(layout_folder "$unit")/signoff.rpt
      if [ -f "$report" ]; then
        grep "^signoff: " "$report" | sed "s/^signoff:/pnr: $unit ($(unit_params "$unit"))/"
      else
        echo "pnr: $unit ($(unit_params "$unit")) has no sign-off report"
      fi
    done
    echo "pnr: ${#passed[@]} passed, ${#failed[@]} failed"
    [ "${#failed[@]}" -eq 0 ]
    ;;
  *)
    echo "unknown mode $mode"
    exit 2
    ;;
esac
