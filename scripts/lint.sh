#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -u
cd "$(dirname "$0")/.."

builds=(
  "bpsw_top full -GPORTS_PER_LEAF=8 -GNUM_PLANES=8"
  "bpsw_top small -GPORTS_PER_LEAF=2 -GNUM_PLANES=2"
)
fails=0
runs=0

lint_one() {
  local top=$1 name=$2
  shift 2
  runs=$((runs + 1))
  echo "lint: verilator $top ($name)"
  if ! verilator --lint-only -Wall --top-module "$top" rtl/lint_waivers.vlt -f "rtl/$top.f" "$@"; then
    fails=$((fails + 1))
  fi
  runs=$((runs + 1))
  echo "lint: slang $top ($name)"
  if ! slang --quiet --top "$top" -f "rtl/$top.f" "$@" --error-limit 20; then
    fails=$((fails + 1))
  fi
}

if [ -f rtl/bpsw_top.f ]; then
  for entry in "${builds[@]}"; do
    read -r top name params <<<"$entry"
    # shellcheck disable=SC2086
    lint_one "$top" "$name" $params
  done
fi

# Units not yet reached from the top are linted on their own
for flist in rtl/bpsw_*.f; do
  top=$(basename "$flist" .f)
  [ "$top" = bpsw_top ] && continue
  if [ -f rtl/bpsw_top.f ] && grep -q "rtl/$top.sv" rtl/bpsw_top.f; then
    continue
  fi
  lint_one "$top" unit
done

if [ "$runs" -eq 0 ]; then
  echo "lint: no file lists found"
  exit 1
fi
echo "$((runs - fails)) passed, $fails failed"
[ "$fails" -eq 0 ]
