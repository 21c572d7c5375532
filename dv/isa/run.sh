#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cases_dir=$root/dv/tests/cases/isa
build=${ISA_BUILD:-$root/build/isa}
cross_cc=${RISCV_CC:-riscv64-linux-gnu-gcc}
qemu=${QEMU_RISCV64:-qemu-riscv64}
host_cc=${CC:-gcc}
time_limit=${ISA_TIMEOUT:-60}

# Builds of the model and the VLEN that the simulator runs each at
builds="small:256 lane1:128"

# Pin QEMU to undisturbed tails and masked-off elements, which is also its default
qemu_cpu="rv64,v=true,rvv_ta_all_1s=false,rvv_ma_all_1s=false"

passed=0
failed=0

verdict() {
  echo "$1"
  case $1 in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
}

finish() {
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
  exit $?
}

# TOOLS
for tool in "$cross_cc" "$qemu" "$host_cc" timeout; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    verdict "FAIL setup: $tool not found (install qemu-user and gcc-riscv64-linux-gnu)"
    finish
  fi
done
if [ ! -f "$cases_dir/cases.txt" ]; then
  verdict "FAIL setup: $cases_dir/cases.txt missing"
  finish
fi

mkdir -p "$build/bin" "$build/out"

# REPLAY DRIVER
if ! "$host_cc" -O2 -std=c99 -Wall -Wextra -Werror -I"$root/dv/model" \
  -o "$build/replay" "$root/dv/isa/replay.c" "$root/dv/model/dvr_model.c" \
  > "$build/replay.log" 2>&1; then
  cat "$build/replay.log"
  verdict "FAIL setup: replay driver does not build"
  finish
fi

# CASES
seed=0
first_output=
store_output=
while read -r name program defines; do
  case $name in
    '' | '#'*) continue ;;
  esac
  seed=$((seed + 1))
  flags=(-DCASE="$name" -DSEED="$seed")
  known=()
  for define in $defines; do
    case $define in
      known=*) known=(--known "${define#known=}") ;;
      *) flags+=("-D$define") ;;
    esac
  done

  binary=$build/bin/$name
  if ! "$cross_cc" -O2 -Wall -Wextra -Werror -march=rv64gcv -mabi=lp64d \
    -static -I"$cases_dir" "${flags[@]}" -o "$binary" \
    "$cases_dir/$program.c" > "$build/bin/$name.log" 2>&1; then
    for entry in $builds; do
      verdict "FAIL $name ${entry%%:*}: does not compile (log $build/bin/$name.log)"
    done
    continue
  fi

  for entry in $builds; do
    config=${entry%%:*}
    vlen=${entry##*:}
    output=$build/out/$name.$config.txt
    if ! timeout "$time_limit" "$qemu" -cpu "$qemu_cpu,vlen=$vlen" "$binary" \
      < /dev/null > "$output" 2> "$output.err"; then
      verdict "FAIL $name $config: simulator run failed (log $output.err)"
      continue
    fi
    report=$("$build/replay" "$config" "$output" "${known[@]}" < /dev/null)
    status=$?
    line=${report%%$'\n'*}
    if [ "$status" -eq 0 ] && [ "${line%% *}" = PASS ]; then
      verdict "$line"
      [ -n "$first_output" ] || first_output="$config $output"
      if [ -z "$store_output" ] && grep -q '^stored ' "$output"; then
        store_output="$config $output"
      fi
    else
      case $line in
        FAIL*) verdict "$line" ;;
        *) verdict "FAIL $name $config: replay exited with $status" ;;
      esac
      [ "$report" = "$line" ] || echo "${report#*$'\n'}"
    fi
  done
done < "$cases_dir/cases.txt"

# CONTROLS
# A changed destination byte, a cut-off output and a stray line must all be caught
if [ -n "$first_output" ]; then
  config=${first_output%% *}
  output=${first_output#* }
  awk '/^out v8 / { c = substr($3, 1, 1); $3 = (c == "0" ? "1" : "0") substr($3, 2) } { print }' \
    "$output" > "$build/out/control_byte.txt"
  head -n -1 "$output" > "$build/out/control_cut.txt"
  sed '3i stray 00' "$output" > "$build/out/control_stray.txt"
  for control in byte cut stray; do
    file=$build/out/control_$control.txt
    if cmp -s "$file" "$output"; then
      verdict "FAIL control_$control $config: output was not changed"
    elif "$build/replay" "$config" "$file" > "$file.log" 2>&1; then
      verdict "FAIL control_$control $config: replay accepted a changed output"
    else
      verdict "PASS control_$control $config"
    fi
  done
else
  verdict "FAIL controls: no passing case to change"
fi

# A changed byte of the memory a segment store left must be caught too
if [ -n "$store_output" ]; then
  config=${store_output%% *}
  output=${store_output#* }
  file=$build/out/control_stored.txt
  awk '/^stored / { c = substr($2, 1, 1); $2 = (c == "0" ? "1" : "0") substr($2, 2) } { print }' \
    "$output" > "$file"
  if cmp -s "$file" "$output"; then
    verdict "FAIL control_stored $config: output was not changed"
  elif "$build/replay" "$config" "$file" > "$file.log" 2>&1; then
    verdict "FAIL control_stored $config: replay accepted a changed store"
  else
    verdict "PASS control_stored $config"
  fi
else
  verdict "FAIL control_stored: no passing segment store to change"
fi

finish
