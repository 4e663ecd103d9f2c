#!/usr/bin/env bash
# Builds and runs every test named in dv/tests.list; prints one line per run and a summary.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD:-$root/build}/test
jobs=${JOBS:-$(nproc)}
filter=${TESTS:-}
coverage=${COVERAGE:-0}
# Instrumented builds live apart from the plain ones, so switching between
# make test and make coverage does not rebuild every bench.
coverage_data=${BUILD:-$root/build}/coverage/data
[[ $coverage == 1 ]] && build=${BUILD:-$root/build}/coverage/test
mkdir -p "$build"
rm -rf "$build/results"
mkdir -p "$build/results"
if [[ $coverage == 1 ]]; then
  rm -rf "$coverage_data"
  mkdir -p "$coverage_data"
fi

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

# PLAN
# One Verilator binary per (bench, configuration); lines: run bench config seed plusargs...
runs=()
run_build=()
declare -A builds
while read -r run bench config seed rest; do
  [[ -z "$run" || "$run" == \#* ]] && continue
  [[ -n "$filter" && ! "$run" =~ $filter ]] && continue
  runs+=("$run|$bench|$config|$seed|$rest")
  run_build+=("$bench|$config")
  builds["$bench|$config"]=pending
done < "$root/dv/tests.list"

# Builds and runs start heaviest first, so the top-level builds and the long
# ordering engine runs are not left to the end. The weight is a rough guess.
weight() {
  local bench=${1%|*} config=${1#*|} value
  case $config in
    large | home_large) value=4 ;;
    default | home_default) value=3 ;;
    mixed) value=2 ;;
    small) value=1 ;;
    *) value=0 ;;
  esac
  case $bench in
    system) value=$((value + 30)) ;;
    top | home) value=$((value + 20)) ;;
    order_engine) value=$((value + 10)) ;;
  esac
  echo "$value"
}

build_order=()
while read -r _ key; do
  build_order+=("$key")
done < <(for key in "${!builds[@]}"; do echo "$(weight "$key") $key"; done | sort -s -k1,1nr)

run_order=()
while read -r _ index; do
  run_order+=("$index")
done < <(for index in "${!runs[@]}"; do echo "$(weight "${run_build[index]}") $index"; done | sort -s -k1,1nr)

# RUNTIME
# Every bench links the same Verilator runtime objects, built with the same
# options, so they are compiled once, in the background, and copied into each
# build before its C++ compile. A build compiles its own if this step fails.
verilator_options=(--timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-initial unique --x-assign unique)
optimization=(OPT_SLOW=-O0 OPT_GLOBAL=-O0)
runtime_objects=(verilated verilated_dpi verilated_threads verilated_timing)
# Verilator splits a straight-line always_comb into its statements and then
# counts the block only when it settles at time zero, so instrumented builds
# keep blocks whole.
if [[ $coverage == 1 ]]; then
  verilator_options+=(--coverage-line --coverage-user -fno-split)
  runtime_objects+=(verilated_cov verilated_covergroup)
fi
runtime=$build/runtime
rm -rf "$runtime"
mkdir -p "$runtime"
printf 'module mkc_tb_runtime;\n  initial begin\n    #1;\n    $finish;\n  end\nendmodule\n' \
  > "$runtime/mkc_tb_runtime.sv"
(
  if (verilator --cc --exe --main "${verilator_options[@]}" -j 2 -Mdir "$runtime/obj" \
        --top-module mkc_tb_runtime "$runtime/mkc_tb_runtime.sv" \
      && make -C "$runtime/obj" -f Vmkc_tb_runtime.mk -j 4 "${optimization[@]}" \
        "${runtime_objects[@]/%/.o}") > "$runtime/build.log" 2>&1; then
    touch "$runtime/ready"
  else
    touch "$runtime/failed"
  fi
) &
runtime_pid=$!

# The top-level and system models are large and their runs short, so they are compiled
# without optimization. The unit benches are small and run far longer (the
# ordering engine runs take minutes at -O0 and seconds at -O1). Verilator
# splits a model's C++ into as many files as it has build jobs, so the large
# models get more.
fast_optimization() {
  if [[ $1 == top || $1 == home || $1 == system ]]; then
    echo -O0
  else
    echo -O1
  fi
}

build_jobs() {
  if [[ $1 == top || $1 == home || $1 == system ]]; then
    echo 4
  else
    echo 2
  fi
}

build_one() {
  local bench=$1 config=$2 params=$3
  local dir=$build/$bench.$config
  local bench_dir=dv/unit/$bench
  [[ -d $root/$bench_dir ]] || bench_dir=dv/$bench
  local top
  top=$(grep -ho '^module tb_[A-Za-z0-9_]*' "$root/$bench_dir"/*.sv | head -1 | cut -d' ' -f2)
  local threads
  threads=$(build_jobs "$bench")
  local start=$SECONDS
  rm -f "$dir/sim"
  mkdir -p "$dir/obj"

  # Coverage counts start once reset has taken hold, in every bench with a
  # clock and a reset.
  local extra=()
  if [[ $coverage == 1 ]] && grep -qw rst_n "$root/$bench_dir"/*.sv && grep -qw clk "$root/$bench_dir"/*.sv; then
    printf 'bind %s mkc_coverage_start u_coverage_start (\n  .clk  (clk),\n  .rst_n(rst_n)\n);\n' \
      "$top" > "$dir/coverage_start.sv"
    extra=(dv/coverage/mkc_coverage_start.sv "$dir/coverage_start.sv")
  fi

  # Verilate, then wait for the shared runtime, then compile and link.
  if (cd "$root" && verilator --cc --exe --main "${verilator_options[@]}" -j "$threads" \
        -Mdir "$dir/obj" -o "../sim" --top-module "$top" \
        $params -f "$bench_dir/files.f" "${extra[@]}") > "$dir/build.log" 2>&1; then
    while [[ ! -e $runtime/ready && ! -e $runtime/failed ]]; do
      sleep 1
    done
    local shared=()
    if [[ -e $runtime/ready ]] && ! grep -q -- '-CFLAGS' "$root/$bench_dir/files.f"; then
      for object in "${runtime_objects[@]}"; do
        cp -p "$runtime/obj/$object.o" "$runtime/obj/$object.d" "$dir/obj/"
        shared+=("--assume-old=$object.o")
      done
    fi
    make -C "$dir/obj" -f "V$top.mk" -j "$threads" "${optimization[@]}" \
      OPT_FAST="$(fast_optimization "$bench")" "${shared[@]}" \
      >> "$dir/build.log" 2>&1
  fi
  if [[ ! -x $dir/sim ]]; then
    echo "BUILD FAILED $bench.$config (see $dir/build.log)"
    tail -20 "$dir/build.log"
    return 1
  fi
  echo "build $bench.$config $((SECONDS - start))" >> "$build/results/times"
}

run_one() {
  local line=$1
  IFS='|' read -r run bench config seed rest <<< "$line"
  local dir=$build/$bench.$config
  local log=$build/$run.log
  local start=$SECONDS
  if [[ ! -x $dir/sim ]]; then
    echo "FAIL $run (no binary)"
    return
  fi
  local data=()
  [[ $coverage == 1 ]] && data=(+verilator+coverage+file+"$coverage_data/$run.dat")
  (cd "$root" && timeout 1200 "$dir/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" "${data[@]}" $rest) > "$log" 2>&1
  local rc=$?
  echo "run $run $((SECONDS - start))" >> "$build/results/times"
  if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -qE '^(TEST FAILED|%Error|%Fatal)' "$log"; then
    echo "PASS $run $(grep '^RESULT' "$log" | tr '\n' ' ')"
  else
    echo "FAIL $run (rc $rc, log $log)"
    grep -E '^(TEST FAILED|ERROR|%Error|%Fatal|Assertion)' "$log" | head -5 | sed 's/^/    /'
  fi
}

# SCHEDULE
# At most $jobs tasks at once. Builds take a free slot first, and a run starts
# as soon as its binary is finished instead of after every build.
declare -A task_of
running=0
next_build=0
waiting=("${run_order[@]}")
while :; do
  while (( running < jobs )); do
    if (( next_build < ${#build_order[@]} )); then
      key=${build_order[next_build]}
      next_build=$((next_build + 1))
      builds[$key]=building
      build_one "${key%|*}" "${key#*|}" "${config_params[${key#*|}]:-}" &
      task_of[$!]="build $key"
      running=$((running + 1))
      continue
    fi
    pick=-1
    for slot in "${!waiting[@]}"; do
      state=${builds[${run_build[${waiting[slot]}]}]}
      if [[ $state == done ]]; then
        pick=$slot
        break
      fi
    done
    (( pick < 0 )) && break
    index=${waiting[pick]}
    unset 'waiting[pick]'
    run_one "${runs[index]}" > "$build/results/$index" &
    task_of[$!]="run $index"
    running=$((running + 1))
  done
  (( running == 0 )) && break
  wait -n -p finished
  [[ -z ${task_of[$finished]:-} ]] && continue
  running=$((running - 1))
  read -r kind key <<< "${task_of[$finished]}"
  unset 'task_of[$finished]'
  [[ $kind == build ]] && builds[$key]=done
done

# SUMMARY
# A failing run that is listed as a known issue is reported as XFAIL and does not fail the target.
passed=0; failed=0; expected=0
[[ $coverage == 1 ]] && : > "$coverage_data/runs"
for index in "${!runs[@]}"; do
  if ! grep -qE '^(PASS|FAIL) ' "$build/results/$index" 2> /dev/null; then
    echo "FAIL ${runs[index]%%|*} (no result)" >> "$build/results/$index"
  fi
  while IFS= read -r line; do
    read -r verdict run _ <<< "$line"
    if [[ $coverage == 1 && $verdict =~ ^(PASS|FAIL)$ ]]; then
      echo "$run $verdict" >> "$coverage_data/runs"
    fi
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
  done < "$build/results/$index"
done
wait "$runtime_pid" 2> /dev/null
[[ -e $runtime/failed ]] && echo "NOTE the Verilator runtime was not shared (see $runtime/build.log)"
echo "tests: $passed passed, $failed failed, $expected known failures"
[[ $failed -eq 0 && ${#runs[@]} -gt 0 ]]
