#!/usr/bin/env bash
# Builds and runs every test named in dv/tests.list; prints one line per run and a summary.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}/test
jobs=${JOBS:-$(nproc)}
filter=${TESTS:-}
mkdir -p "$build"

declare -A config_params
while read -r name params; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  config_params[$name]="$params"
done < "$root/dv/configs.list"

known=" "
if [[ -f "$root/dv/known_failures.list" ]]; then
  while read -r name _; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    known+="$name "
  done < "$root/dv/known_failures.list"
fi

# BUILD
# One Verilator binary per (bench, configuration); lines: run bench config seed plusargs...
runs=()
declare -A builds
while read -r run bench config seed rest; do
  [[ -z "$run" || "$run" == \#* ]] && continue
  [[ -n "$filter" && ! "$run" =~ $filter ]] && continue
  runs+=("$run|$bench|$config|$seed|$rest")
  builds["$bench|$config"]=1
done < "$root/dv/tests.list"

build_one() {
  local bench=$1 config=$2 params=$3 root=$4 build=$5
  local dir=$build/$bench.$config
  local bench_dir=dv/unit/$bench
  [[ -d $root/$bench_dir ]] || bench_dir=dv/$bench
  local top
  top=$(grep -ho '^module tb_[A-Za-z0-9_]*' "$root/$bench_dir"/*.sv | head -1 | cut -d' ' -f2)
  mkdir -p "$dir"
  if ! (cd "$root" && verilator --binary --timing --assert -j 2 \
      -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique \
      -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
      -Mdir "$dir/obj" -o "../sim" --top-module "$top" \
      $params -f "$bench_dir/files.f") > "$dir/build.log" 2>&1; then
    echo "BUILD FAILED $bench.$config (see $dir/build.log)"
    tail -20 "$dir/build.log"
    return 1
  fi
}
export -f build_one

for key in "${!builds[@]}"; do
  bench=${key%|*}
  config=${key#*|}
  printf '%s\0%s\0%s\0' "$bench" "$config" "${config_params[$config]:-}"
done | xargs -0 -n 3 -P "$jobs" bash -c 'build_one "$0" "$1" "$2" '"$root $build"

# RUN
run_one() {
  local line=$1 build=$2 root=$3
  IFS='|' read -r run bench config seed rest <<< "$line"
  local dir=$build/$bench.$config
  local log=$build/$run.log
  if [[ ! -x $dir/sim ]]; then
    echo "FAIL $run (no binary)"
    return
  fi
  (cd "$root" && timeout 1200 "$dir/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" $rest) > "$log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -qE '^(TEST FAILED|%Error|%Fatal)' "$log"; then
    echo "PASS $run $(grep '^RESULT' "$log" | tr '\n' ' ')"
  else
    echo "FAIL $run (rc $rc, log $log)"
    grep -E '^(TEST FAILED|ERROR|%Error|%Fatal|Assertion)' "$log" | head -5 | sed 's/^/    /'
  fi
}
export -f run_one

results=$(printf '%s\0' "${runs[@]}" | xargs -0 -n 1 -P "$jobs" bash -c 'run_one "$0" '"$build $root")

# SUMMARY
# A failing run that is listed as a known issue is reported as XFAIL and does not fail the target.
passed=0; failed=0; expected=0
while IFS= read -r line; do
  read -r verdict run _ <<< "$line"
  if [[ "$verdict" == FAIL && "$known" == *" $run "* ]]; then
    echo "XFAIL${line#FAIL}"
    expected=$((expected + 1))
    continue
  fi
  echo "$line"
  if [[ "$verdict" == PASS ]]; then
    passed=$((passed + 1))
  elif [[ "$verdict" == FAIL ]]; then
    failed=$((failed + 1))
  fi
done <<< "$results"
echo "tests: $passed passed, $failed failed, $expected known failures"
[[ $failed -eq 0 && ${#runs[@]} -gt 0 ]]
