#!/usr/bin/env bash
# Elaborate each shipped build in Yosys and check for latches, loops and bad drivers
set -u
cd "$(dirname "$0")/.."
out=${1:-build/elab}
mkdir -p "$out"
export TMPDIR=/tmp

targets=()
if [ -f rtl/bpsw_top.f ]; then
  targets+=("bpsw_top full -GPORTS_PER_LEAF=8 -GNUM_PLANES=8")
  targets+=("bpsw_top small -GPORTS_PER_LEAF=2 -GNUM_PLANES=2")
fi
for flist in rtl/bpsw_*.f; do
  top=$(basename "$flist" .f)
  [ "$top" = bpsw_top ] && continue
  if [ -f rtl/bpsw_top.f ] && grep -q "rtl/$top.sv" rtl/bpsw_top.f; then
    continue
  fi
  targets+=("$top unit")
done
if [ ${#targets[@]} -eq 0 ]; then
  echo "elab: no file lists found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Elaborate the targets side by side, the full-size top first
jobs=${ELAB_JOBS:-2}
started=$SECONDS
rm -f "$out"/*.rc
for entry in "${targets[@]}"; do
  read -r top name params <<<"$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "elab: $top ($name) started"
  # Latches are any $dlatch family cell left after proc; check -assert turns loop,
  # undriven and multiple-driver warnings into errors
  script="read_slang -D SYNTHESIS --top $top -f rtl/$top.f $params; hierarchy -top $top; proc; opt_clean; \
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; check -assert; stat -top $top"
  (
    begin=$SECONDS
    yosys -q -l "$out/$top.$name.log" -p "$script" >/dev/null 2>&1
    echo $? >"$out/$top.$name.rc"
    echo "elab: $top ($name) finished after $((SECONDS - begin)) s"
  ) &
done
wait

# Report in list order; a target without an exit status failed
fails=0
for entry in "${targets[@]}"; do
  read -r top name _ <<<"$entry"
  log="$out/$top.$name.log"
  echo "elab: $top ($name)"
  if [ "$(cat "$out/$top.$name.rc" 2>/dev/null)" = 0 ]; then
    echo "  clean"
  else
    echo "  FAILED, see $log"
    grep -E "ERROR|Warning|found logic loop|undriven|multiple" "$log" 2>/dev/null | head -20
    fails=$((fails + 1))
  fi
done
echo "elab: all targets done in $((SECONDS - started)) s"
echo "$((${#targets[@]} - fails)) passed, $fails failed"
[ "$fails" -eq 0 ]
