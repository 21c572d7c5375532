#!/bin/sh
# Checks the undo log and transfer buffer models with rumur. With
# --counterexamples it also turns each design rule back and expects an error.
set -u

cd "$(dirname "$0")/../.."
out="${BUILD:-build}/murphi"
limit="${MURPHI_TIMEOUT:-300}"
threads="${MURPHI_THREADS:-0}"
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
  if ! rumur --pack-state off --threads "$threads" "$model" -o "$out/$name.c" > "$log" 2>&1; then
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
  # An uncovered cover is an error without a trace, so it gives no reason.
  reason=$(grep -A 2 'error trace for the error' "$log" | sed -n 3p \
    | sed 's/^[[:space:]]*//;s/ [^ ]*\.m:[0-9.-]*://')
  # A model without a start state explores nothing and reports no error.
  case "$explored" in
    ""|"0 states"*)
      echo "FAIL $name (no states explored, log $log)"
      return 1
      ;;
  esac
  if [ "$expect" = clean ] && [ $status -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "PASS $name ($explored)"
  elif [ "$expect" = error ] && [ $status -eq 1 ] && grep -qE '^[[:space:]]*1 error\(s\) found' "$log" \
       && [ -n "$reason" ]; then
    echo "PASS $name (counterexample found: $reason, $explored)"
  else
    echo "FAIL $name (exit $status, log $log)"
    return 1
  fi
}

# variant NAME MODEL EXPECT SCRIPT checks a copy of MODEL edited by the sed
# SCRIPT, which must change it.
variant() {
  name=$1
  model=$2
  expect=$3
  script=$4
  copy="$out/$name.m"
  sed "$script" "$model" > "$copy"
  if cmp -s "$model" "$copy"; then
    echo "FAIL $name (setting not found)"
    return 1
  fi
  check "$name" "$copy" "$expect"
}

# Transfer buffer sizes beside the default, and the rule it had before. At
# three entries the oldest load keeps two, so that the buffer can still fill.
four='s/^  NINSTR: 3;/  NINSTR: 4;/;s/^  NPART: 2;/  NPART: 1;/;s/^  NBUF: 4;/  NBUF: 3;/;s/^  KEEP_OLDEST: 3;/  KEEP_OLDEST: 2;/'
one_bank='s/^  NBANK: 2;/  NBANK: 1;/;s/^  NCHOICE: 9;/  NCHOICE: 3;/'
old_rule='s/^  OLD_RULE: false;/  OLD_RULE: true;/'

# Second pipeline part (two tags, two entries per sub-log, every request),
# and a witness that the read checks reach a row the drain has restored
witness='s/^  RESTORED_READ_WITNESS: false;/  RESTORED_READ_WITNESS: true;/'
two_tags='s/^  NTAG: 3;/  NTAG: 2;/;s/^  LOGCAP: 1;/  LOGCAP: 2;/;s/^  NONSPEC: false;/  NONSPEC: true;/;s/^  DISABLED_WRITES: false;/  DISABLED_WRITES: true;/'

failed=0
check message dv/murphi/message.m clean || failed=1
check pipeline dv/murphi/pipeline.m clean || failed=1
variant pipeline_two dv/murphi/pipeline.m clean "$two_tags" || failed=1
variant pipeline_restored_read dv/murphi/pipeline.m error "$witness" || failed=1
check transfer dv/murphi/transfer.m clean || failed=1
variant transfer_one_bank dv/murphi/transfer.m clean "$one_bank" || failed=1
variant transfer_four dv/murphi/transfer.m clean "$four" || failed=1
variant transfer_old dv/murphi/transfer.m clean "$old_rule" || failed=1
variant transfer_old_four dv/murphi/transfer.m clean "$four;$old_rule" || failed=1

if [ "${1:-}" = --counterexamples ]; then
  for pair in message:READ_MERGES_QUEUE message:SKIP_NEEDS_COVER message:DRAIN_WAITS_SAVES \
              pipeline:FREE_KEPT_AT_FAULT pipeline:ISSUE_WAITS_ROLLBACK \
              transfer:RESERVE_OLDER transfer:GROUP_ORDER \
              transfer:WAW_FLAG transfer:WAR_FLAG; do
    model=${pair%%:*}
    rule=${pair#*:}
    variant "${model}_$rule" "dv/murphi/$model.m" error "s/^\\(  $rule: \\)true;/\\1false;/" \
      || failed=1
  done
fi

# Load-store ordering: the default, one store-queue entry and the indexed
# part, and with --counterexamples each rule turned back
lsu=dv/murphi/lsu_order.m
lsu_indexed='s/^  INDEXED: false;/  INDEXED: true;/'
lsu_small='s/^  SQ_DEPTH: 2;/  SQ_DEPTH: 1;/'
check lsu_order "$lsu" clean || failed=1
variant lsu_order_small_queue "$lsu" clean "$lsu_small" || failed=1
variant lsu_order_indexed "$lsu" clean "$lsu_indexed" || failed=1
if [ "${1:-}" = --counterexamples ]; then
  for rule in RANGE_CHECK AGE_CHECK TABLE_CHECK SECOND_WRITE_WAITS PAGE_GATE PENDING_RULE; do
    variant "lsu_order_$rule" "$lsu" error "s/^\\(  $rule: \\)true;/\\1false;/" || failed=1
  done
  variant lsu_order_INDEX_ORDER "$lsu" error "$lsu_indexed;s/^  INDEX_ORDER: true;/  INDEX_ORDER: false;/" \
    || failed=1
  variant lsu_order_STOP_AT_ANY_FAULT "$lsu" error \
    "$lsu_small;s/^  STOP_AT_ANY_FAULT: true;/  STOP_AT_ANY_FAULT: false;/" || failed=1
fi

exit $failed
