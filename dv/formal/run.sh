#!/usr/bin/env bash
# Usage: dv/formal/run.sh [-f SBY_FILE] [task ...]   (from the repository root)
set -u

SBY_FILE=dv/formal/dvr_formal.sby
if [ "${1:-}" = "-f" ]; then
  SBY_FILE="$2"
  shift 2
fi
NAME=$(basename "$SBY_FILE" .sby)
OUT="${BUILD:-build}/formal"
JOBS="${JOBS:-4}"

# Yosys's abc stalls under a long TMPDIR
export TMPDIR=/tmp

missing=0
for tool in sby yosys yosys-abc; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL formal: $tool not found"
    missing=1
  fi
done
if [ ! -f "$SBY_FILE" ]; then
  echo "FAIL formal: $SBY_FILE not found"
  missing=1
fi
if [ "$missing" -ne 0 ]; then
  echo "0 passed, 1 failed"
  exit 1
fi

if [ "$#" -gt 0 ]; then
  tasks=("$@")
else
  mapfile -t tasks < <(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^#/d;/^$/d;p}' "$SBY_FILE" | awk '{print $1}')
fi

mkdir -p "$OUT"

# One task: sby exits 0 only on PASS, and the status line must say so too
run_task() {
  local task="$1"
  # Each task gets a folder of its own, since sby -f removes the status
  # database that tasks of one prefix share.
  local dir="$OUT/$task/${NAME}_$task"
  local log="$OUT/${NAME}_$task.log"
  local start end status
  start=$(date +%s)
  mkdir -p "$OUT/$task"
  sby -f --prefix "$OUT/$task/$NAME" "$SBY_FILE" "$task" > "$log" 2>&1
  local rc=$?
  end=$(date +%s)
  status=$(grep -o 'DONE ([A-Z]*' "$dir/logfile.txt" 2> /dev/null | tail -1 | sed 's/DONE (//')
  if [ "$rc" -eq 0 ] && [ "$status" = "PASS" ]; then
    echo "PASS $task $((end - start))s"
  else
    echo "FAIL $task ${status:-NOSTATUS} rc=$rc $((end - start))s (log $log)"
  fi
}
export -f run_task
export OUT SBY_FILE NAME

printf '%s\n' "${tasks[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_task {}' | tee "$OUT/$NAME.results"

passed=$(grep -c '^PASS' "$OUT/$NAME.results")
failed=$((${#tasks[@]} - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
