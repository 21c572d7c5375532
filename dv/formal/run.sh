#!/usr/bin/env bash
# Usage: dv/formal/run.sh [-f SBY_FILE]... [task ...]   (from the repository root)
set -u

SBY_FILES=()
while [ "${1:-}" = "-f" ]; do
  SBY_FILES+=("$2")
  shift 2
done
if [ "${#SBY_FILES[@]}" -eq 0 ]; then
  SBY_FILES=(dv/formal/dvr_formal.sby)
fi
OUT="${BUILD:-build}/formal"
JOBS="${JOBS:-4}"

# Yosys's abc stalls under a long TMPDIR
export TMPDIR=/tmp

missing=0
for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL formal: $tool not found"
    missing=1
  fi
done
for file in "${SBY_FILES[@]}"; do
  if [ ! -f "$file" ]; then
    echo "FAIL formal: $file not found"
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  echo "0 passed, 1 failed"
  exit 1
fi

# Pairs of file and task, every task of every file unless tasks are named
pairs=()
for file in "${SBY_FILES[@]}"; do
  mapfile -t listed < <(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^#/d;/^$/d;p}' "$file" | awk '{print $1}')
  for task in "${listed[@]}"; do
    if [ "$#" -eq 0 ] || printf '%s\n' "$@" | grep -qx "$task"; then
      pairs+=("$file $task")
    fi
  done
done
if [ "${#pairs[@]}" -eq 0 ] || { [ "$#" -gt 0 ] && [ "${#pairs[@]}" -ne "$#" ]; }; then
  echo "FAIL formal: tasks not found: $*"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$OUT"

# One task: sby exits 0 only on PASS, and the status line must say so too
run_task() {
  local file="$1"
  local task="$2"
  local name
  name=$(basename "$file" .sby)
  # Each task gets a folder of its own, since sby -f removes the status
  # database that tasks of one prefix share.
  local dir="$OUT/$task/${name}_$task"
  local log="$OUT/${name}_$task.log"
  local start end status
  start=$(date +%s)
  mkdir -p "$OUT/$task"
  sby -f --prefix "$OUT/$task/$name" "$file" "$task" > "$log" 2>&1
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
export OUT

results="$OUT/results.txt"
printf '%s\n' "${pairs[@]}" | xargs -P "$JOBS" -L 1 bash -c 'run_task "$0" "$1"' | tee "$results"

passed=$(grep -c '^PASS' "$results")
failed=$((${#pairs[@]} - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
