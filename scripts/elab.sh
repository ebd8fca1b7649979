#!/usr/bin/env bash
# Elaborate each shipped build in Yosys and check for latches, loops and bad drivers
set -u
cd "$(dirname "$0")/.."
out=${1:-build/elab}
mkdir -p "$out"
export TMPDIR=/tmp

targets=()
if [ -f rtl/bpsw_top.f ]; then
  targets+=("bpsw_top small -GPORTS_PER_LEAF=2 -GNUM_PLANES=2")
  targets+=("bpsw_top full -GPORTS_PER_LEAF=8 -GNUM_PLANES=8")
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
  exit 1
fi

fails=0
for entry in "${targets[@]}"; do
  read -r top name params <<<"$entry"
  log="$out/$top.$name.log"
  echo "elab: $top ($name)"
  # Latches are any $dlatch family cell left after proc; check -assert turns loop,
  # undriven and multiple-driver warnings into errors
  script="read_slang -D SYNTHESIS --top $top -f rtl/$top.f $params; hierarchy -top $top; proc; opt_clean; \
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; check -assert; stat -top $top"
  if yosys -q -l "$log" -p "$script" >/dev/null 2>&1; then
    echo "  clean"
  else
    echo "  FAILED, see $log"
    grep -E "ERROR|Warning|found logic loop|undriven|multiple" "$log" | head -20
    fails=$((fails + 1))
  fi
done
echo "$((${#targets[@]} - fails)) passed, $fails failed"
[ "$fails" -eq 0 ]
