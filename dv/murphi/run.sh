#!/bin/sh
# Checks the undo log models with rumur. With --counterexamples it also
# turns each corrected rule back to the literal one and expects an error.
set -u

cd "$(dirname "$0")/../.."
out="${BUILD:-build}/murphi"
limit="${MURPHI_TIMEOUT:-300}"
mkdir -p "$out"

command -v rumur >/dev/null || { echo "FAIL rumur not found"; exit 1; }
command -v cc >/dev/null || { echo "FAIL cc not found"; exit 1; }

# check NAME MODEL EXPECT runs MODEL and passes when the verdict is EXPECT
# (clean or error).
check() {
  name=$1
  model=$2
  expect=$3
  log="$out/$name.log"
  if ! rumur --pack-state off "$model" -o "$out/$name.c" > "$log" 2>&1; then
    echo "FAIL $name (rumur, log $log)"
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$log" 2>&1; then
    echo "FAIL $name (cc, log $log)"
    return 1
  fi
  timeout "$limit" "$out/$name" >> "$log" 2>&1
  status=$?
  explored=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ "$expect" = clean ] && [ $status -eq 0 ] && grep -q 'No error found' "$log" \
     && [ -n "$explored" ]; then
    echo "PASS $name ($explored)"
  elif [ "$expect" = error ] && [ $status -eq 1 ] && grep -qE '^[[:space:]]*1 error\(s\) found' "$log"; then
    echo "PASS $name (counterexample found, $explored)"
  else
    echo "FAIL $name (exit $status, log $log)"
    return 1
  fi
}

failed=0
check message dv/murphi/message.m clean || failed=1
check pipeline dv/murphi/pipeline.m clean || failed=1

if [ "${1:-}" = --counterexamples ]; then
  for pair in message:READ_WAITS_QUEUE message:SKIP_NEEDS_COVER message:DRAIN_WAITS_SAVES \
              pipeline:READ_WAITS_QUEUE pipeline:FREE_KEPT_AT_FAULT; do
    model=${pair%%:*}
    rule=${pair#*:}
    variant="$out/${model}_$rule.m"
    sed "s/^\\(  $rule: \\)true;/\\1false;/" "dv/murphi/$model.m" > "$variant"
    if ! grep -q "^  $rule: false;" "$variant"; then
      echo "FAIL ${model}_$rule (switch not found)"
      failed=1
      continue
    fi
    check "${model}_$rule" "$variant" error || failed=1
  done
fi

exit $failed
