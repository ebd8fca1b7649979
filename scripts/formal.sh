#!/bin/bash
# SymbiYosys proofs of plane selection
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/formal}
[ $# -gt 0 ] && shift
mkdir -p "$out"
out=$(cd "$out" && pwd)
job=plsel_pin

# Check the tools
for tool in sby yosys yosys-abc yosys-smtbmc boolector; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found on PATH"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Gather the plane selection sources and the harness
files=()
while read -r line; do
  line=${line%%#*}
  line=${line//[[:space:]]/}
  [ -n "$line" ] && files+=("$root/$line")
done < "$root/rtl/bpsw_plsel.f"
files+=("$root/dv/formal/plsel_pin_harness.sv")
for f in "$root/dv/formal/$job.sby" "${files[@]}"; do
  if [ ! -f "$f" ]; then
    echo "formal: missing source $f"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Fill in the file list of the proof
names=""
for f in "${files[@]}"; do names="$names $(basename "$f")"; done
{
  sed "s|@FILES@|${names# }|" "$root/dv/formal/$job.sby"
  echo
  echo "[files]"
  printf '%s\n' "${files[@]}"
} > "$out/$job.sby"

# Read the task names
tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$root/dv/formal/$job.sby" | grep -v '^\[' | grep -v '^ *#' | grep -v '^ *$')
if [ -z "$tasks" ]; then
  echo "formal: no tasks in $job.sby"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ $# -gt 0 ]; then
  tasks="$*"
fi

# Start the tasks side by side, since each runs one solver process
jobs=${FORMAL_JOBS:-4}
started=$SECONDS
for task in $tasks; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "formal: $job $task started at $(date -u +%H:%M:%S)"
  rm -f "$out/${job}_$task.rc"
  (
    begin=$SECONDS
    sby -f -d "$out/${job}_$task" "$out/$job.sby" "$task" > "$out/${job}_$task.log" 2>&1
    echo $? > "$out/${job}_$task.rc"
    echo "formal: $job $task finished after $((SECONDS - begin)) s"
  ) &
done
wait

# Report each task in list order; anything but PASS fails
passed=0
failed=0
for task in $tasks; do
  dir="$out/${job}_$task"
  log="$out/${job}_$task.log"
  rc=$(cat "$out/${job}_$task.rc" 2> /dev/null || echo missing)
  status=$(cat "$dir/status" 2> /dev/null || echo "no status file")
  echo "formal: $job $task: $status (sby exit $rc)"
  bad=0

  # Only reads of table words past the last entry may be undriven
  stray=$(grep -o "Wire [^ ]* is used but has no driver" "$log" | grep -v 'memory.*\$rdmux' | sort -u)
  if [ -n "$stray" ]; then
    echo "formal: $job $task: undriven wires outside the table read multiplexers"
    echo "$stray" | head -20
    bad=1
  fi

  case "$status" in
    PASS*)
      if [ "$rc" != 0 ]; then
        bad=1
      fi
      ;;
    *)
      grep -E "Assert failed|failed assertion|Unreached cover|unreached cover|ERROR|TIMEOUT|UNKNOWN" "$log" | head -20
      bad=1
      ;;
  esac
  grep -E "summary: (engine|Elapsed|reached|unreached|cover)" "$log" | sed "s/^.*summary: /formal: $job $task: /" | head -20
  if [ "$bad" -ne 0 ]; then
    failed=$((failed + 1))
  else
    passed=$((passed + 1))
  fi
done

echo "formal: all tasks done in $((SECONDS - started)) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
