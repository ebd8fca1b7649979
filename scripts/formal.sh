#!/bin/bash
# SymbiYosys proofs
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/formal}
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Gather the plane selection sources and the harness
files=()
while read -r line; do
  line=${line%%#*}
  line=${line//[[:space:]]/}
  [ -n "$line" ] && files+=("$root/$line")
done < "$root/rtl/bpsw_plsel.f"
files+=("$root/dv/formal/plsel_pin_harness.sv")
for f in "${files[@]}"; do
  if [ ! -f "$f" ]; then
    echo "formal: missing source $f"
    exit 1
  fi
done

# Fill in the file list of the proof
names=""
for f in "${files[@]}"; do names="$names $(basename "$f")"; done
{
  sed "s|@FILES@|${names# }|" "$root/dv/formal/plsel_pin.sby"
  echo
  echo "[files]"
  printf '%s\n' "${files[@]}"
} > "$out/plsel_pin.sby"

# Run every task; anything but PASS fails
failed=0
for task in pins reach; do
  echo "formal: plsel_pin $task started"
  sby -f -d "$out/plsel_pin_$task" "$out/plsel_pin.sby" "$task" > "$out/plsel_pin_$task.log" 2>&1
  status=$(cat "$out/plsel_pin_$task/status" 2>/dev/null || echo "ERROR (no status)")
  echo "formal: plsel_pin $task: $status"
  case "$status" in
    PASS*) ;;
    *)
      grep -E "Assert failed|Unreached cover|ERROR" "$out/plsel_pin_$task.log" | head -20
      failed=1
      ;;
  esac
done
exit $failed
