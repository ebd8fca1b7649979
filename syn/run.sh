#!/usr/bin/env bash
# Unit synthesis and layout through the OpenROAD flow
set -u
cd "$(dirname "$0")/.."
root=$(pwd)

mode=${1:?usage: syn/run.sh synth|report|summary|floorplan|pnr OUT [UNIT...|FOLDER...]}
out=$(realpath -m "${2:?output folder missing}")
shift 2
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow directory}"
export TMPDIR=/tmp
cores=${NUM_CORES:-$(nproc)}
run_limit=${RUN_LIMIT:-3600}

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
  echo "$params"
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

# Run one flow target for one unit
flow() {
  local unit=$1 config=$2 target=$3 work=$4
  shift 4
  mkdir -p "$work"
  timeout "$run_limit" make -C "$FLOW_HOME" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/$config" WORK_HOME="$work" \
    BPSW_UNIT="$unit" BPSW_PARAMS="$(unit_params "$unit")" \
    SYNTH_HIERARCHICAL="$(unit_hier "$unit")" \
    NUM_CORES="$cores" "$@" "$target" >"$work/$target.log" 2>&1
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

# Check one laid-out unit against the sign-off rules
signoff_unit() {
  local unit=$1 work
  work=$(layout_folder "$unit")
  flow "$unit" pnr.mk run "$work" RUN_SCRIPT="$root/syn/signoff.tcl"
  mv "$work/run.log" "$work/signoff.rpt"
  grep -q "^signoff: pass" "$work/signoff.rpt"
}

synth_units=(bpsw_rx bpsw_route bpsw_buf bpsw_ordq bpsw_plsel bpsw_leaf bpsw_spine bpsw_tx bpsw_cfg bpsw_err)
# Units that the throughput work does not change come first
pnr_units=(bpsw_rx bpsw_route bpsw_cfg bpsw_err bpsw_spine bpsw_buf bpsw_ordq bpsw_plsel bpsw_leaf bpsw_tx)

case $mode in
  synth)
    [ $# -gt 0 ] && synth_units=("$@")
    fails=0
    for unit in "${synth_units[@]}"; do
      synth_unit "$unit" || fails=$((fails + 1))
    done
    python3 syn/storage.py summary --work "$out" || fails=$((fails + 1))
    [ "$fails" -eq 0 ]
    ;;
  report)
    [ $# -gt 0 ] && synth_units=("$@")
    fails=0
    for unit in "${synth_units[@]}"; do
      report_unit "$unit" || fails=$((fails + 1))
    done
    python3 syn/storage.py summary --work "$out" || fails=$((fails + 1))
    [ "$fails" -eq 0 ]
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
    [ $# -gt 0 ] && pnr_units=("$@")
    fails=0
    for unit in "${pnr_units[@]}"; do
      echo "floorplan: $unit started $(date +%T)"
      if flow "$unit" pnr.mk floorplan "$(layout_folder "$unit")"; then
        echo "floorplan: $unit done $(date +%T)"
      else
        echo "floorplan: $unit FAILED, see $(layout_folder "$unit")/floorplan.log"
        fails=$((fails + 1))
      fi
    done
    [ "$fails" -eq 0 ]
    ;;
  pnr)
    [ $# -gt 0 ] && pnr_units=("$@")
    run_limit=${RUN_LIMIT:-14400}
    fails=0
    for unit in "${pnr_units[@]}"; do
      if [ ! -f "rtl/$unit.f" ]; then
        echo "pnr: $unit has no file list, counted as failed"
        fails=$((fails + 1))
        continue
      fi
      echo "pnr: $unit ($(unit_params "$unit")) started $(date +%T)"
      if ! flow "$unit" pnr.mk finish "$(layout_folder "$unit")"; then
        echo "pnr: $unit FAILED in the flow, see $(layout_folder "$unit")/finish.log"
        fails=$((fails + 1))
      elif ! signoff_unit "$unit"; then
        echo "pnr: $unit FAILED sign-off, see $(layout_folder "$unit")/signoff.rpt"
        fails=$((fails + 1))
      else
        echo "pnr: $unit passed $(date +%T)"
      fi
    done

    # Print the sign-off figures of every unit
    for unit in "${pnr_units[@]}"; do
      report=$(layout_folder "$unit")/signoff.rpt
      if [ -f "$report" ]; then
        grep "^signoff: " "$report" | sed "s/^signoff:/pnr: $unit ($(unit_params "$unit"))/"
      else
        echo "pnr: $unit ($(unit_params "$unit")) has no sign-off report"
      fi
    done
    echo "pnr: $((${#pnr_units[@]} - fails)) passed, $fails failed"
    [ "$fails" -eq 0 ]
    ;;
  *)
    echo "unknown mode $mode"
    exit 2
    ;;
esac
