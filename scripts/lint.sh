#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -u
cd "$(dirname "$0")/.."
out=${1:-build/lint}
jobs=${LINT_JOBS:-4}
mkdir -p "$out"
rm -f "$out"/*.log "$out"/*.rc

builds=(
  "bpsw_top full -GPORTS_PER_LEAF=8 -GNUM_PLANES=8"
  "bpsw_top small -GPORTS_PER_LEAF=2 -GNUM_PLANES=2"
)

# List every run: tool, top module, build name, parameters
runs=()
if [ -f rtl/bpsw_top.f ]; then
  for entry in "${builds[@]}"; do
    read -r top name params <<<"$entry"
    runs+=("verilator $top $name $params" "slang $top $name $params")
  done
fi

# Units not yet reached from the top are linted on their own
for flist in rtl/bpsw_*.f; do
  top=$(basename "$flist" .f)
  [ "$top" = bpsw_top ] && continue
  if [ -f rtl/bpsw_top.f ] && grep -q "rtl/$top.sv" rtl/bpsw_top.f; then
    continue
  fi
  runs+=("verilator $top unit" "slang $top unit")
done

if [ ${#runs[@]} -eq 0 ]; then
  echo "lint: no file lists found"
  echo "0 passed, 1 failed"
  exit 1
fi

lint_one() {
  local tool=$1 top=$2 name=$3
  shift 3
  if [ "$tool" = verilator ]; then
    verilator --lint-only -Wall --top-module "$top" rtl/lint_waivers.vlt -f "rtl/$top.f" "$@"
  else
    slang --quiet --top "$top" -f "rtl/$top.f" "$@" --error-limit 20
  fi
}

# Start the runs in list order, the full-size build first because it takes longest
started=$SECONDS
for index in "${!runs[@]}"; do
  read -r tool top name params <<<"${runs[$index]}"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "lint: $tool $top ($name) started"
  # shellcheck disable=SC2086
  (
    begin=$SECONDS
    lint_one "$tool" "$top" "$name" $params >"$out/$index.log" 2>&1
    echo $? >"$out/$index.rc"
    echo "lint: $tool $top ($name) finished after $((SECONDS - begin)) s"
  ) &
done
wait

# Report each run in list order; a run without an exit status failed
fails=0
for index in "${!runs[@]}"; do
  read -r tool top name _ <<<"${runs[$index]}"
  echo "lint: $tool $top ($name)"
  cat "$out/$index.log" 2>/dev/null
  rc=$(cat "$out/$index.rc" 2>/dev/null || echo missing)
  if [ "$rc" != 0 ]; then
    echo "lint: $tool $top ($name) FAILED (exit $rc)"
    fails=$((fails + 1))
  fi
done
echo "lint: all runs done in $((SECONDS - started)) s"
echo "$((${#runs[@]} - fails)) passed, $fails failed"
[ "$fails" -eq 0 ]
