#!/usr/bin/env bash
# Gate-level checks of a synthesized mkc_iocu or mkc_home netlist: top-level testbench runs in
# Verilator and the X-from-reset bench in Icarus.
# Usage: dv/gate/run.sh <netlist> <config> [run name...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
netlist=${1:-}
config=${2:-}
build=${BUILD:-$root/build}/gate/$config
jobs=${JOBS:-4}
stdcell=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
liberty=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
models=()
for model in fakeregfile_64x64 fakeregfile_128x64 fakeram_256x64 fakeram7_128x64; do
  models+=("$root/dv/models/$model.sv")
done

# BLOCK
# Home configurations are named home_<size> in dv/configs.list, and their top-level runs
# home_rand_<size> in dv/tests.list.
if [[ $config == home_* ]]; then
  top=mkc_home
  bench=home
  bench_top=tb_home
  files=dv/gate/home_files.f
  x_bench=tb_gate_reset_home
  x_name=gate_x_reset_home
  runs=("home_rand_${config#home_}")
else
  top=mkc_iocu
  bench=top
  bench_top=tb_iocu
  files=dv/gate/files.f
  x_bench=tb_gate_reset
  x_name=gate_x_reset
  runs=("top_rand_$config")
fi
if (($# > 2)); then
  runs=("${@:3}")
fi

# A run named top_rand_small in dv/tests.list reports as gate_verilator_rand_small, and
# home_rand_small as gate_verilator_home_rand_small.
verilator_names=()
for run in "${runs[@]}"; do
  verilator_names+=("gate_verilator_${run#top_}")
done

fail_both() {
  local name
  for name in "${verilator_names[@]}"; do
    echo "FAIL $name ($1)"
  done
  echo "FAIL $x_name ($1)"
  exit 1
}

[[ -n $netlist && -n $config ]] || fail_both "usage: dv/gate/run.sh <netlist> <config> [run name]"
[[ -f $netlist ]] || fail_both "no netlist at $netlist"
params=$(awk -v c="$config" '$1 == c { $1 = ""; print }' "$root/dv/configs.list")
[[ -n $params ]] || fail_both "no configuration $config in dv/configs.list"
for run in "${runs[@]}"; do
  awk -v r="$run" -v b="$bench" -v c="$config" '$1 == r && $2 == b && $3 == c { found = 1 }
    END { exit !found }' "$root/dv/tests.list" ||
    fail_both "no top-level run $run of configuration $config in dv/tests.list"
done
[[ -n ${FLOW_HOME:-} && -d $stdcell && -d $liberty ]] || fail_both "FLOW_HOME does not hold the ASAP7 platform"
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
grep -q "^module $top(" "$netlist" || fail_both "no module $top in $netlist"
mkdir -p "$build"

# NETLIST CONFIGURATION
# Only the data width and the CPU port count show at the ports, so the tracker counts and
# the snoop filter size cannot be checked here.
parameter() {
  sed -n "s/.*-G$1=\([0-9]*\).*/\1/p" <<< "$params"
}

input_width() {
  awk -v header="module $top(" -v port="$1;" 'index($0, header) == 1 { inside = 1; next }
    inside && /^endmodule/ { exit }
    inside && $1 == "input" && $NF == port {
      if (NF == 2) { print 1; exit }
      range = $2; sub(/^\[/, "", range); sub(/:.*/, "", range); print range + 1; exit
    }' "$netlist"
}

check_width() {
  local port=$1 name=$2 expected=$3
  local width
  width=$(input_width "$port")
  [[ $width == "$expected" ]] ||
    fail_both "netlist $port is ${width:-missing} bits, configuration $config has $name $expected"
}

data_width=$(parameter DATA_WIDTH)
x_parameters=(-P "$x_bench.DATA_WIDTH=$data_width")
if [[ $top == mkc_home ]]; then
  cpu_ports=$(parameter NUM_CPU_PORTS)
  check_width io_rxdat_data DATA_WIDTH "$data_width"
  check_width cpu_rxreq_valid NUM_CPU_PORTS "$cpu_ports"
  x_parameters+=(-P "$x_bench.NUM_CPU_PORTS=$cpu_ports")
else
  check_width axi_wdata DATA_WIDTH "$data_width"
fi

status=0

# VERILATOR
# The stock cell models drive their inner nets from specify blocks, which Verilator ignores, so
# the cells are modelled from the functions in the Liberty files, written out by Yosys. The
# netlist's top is renamed so the parameterized shell can take its place in the testbench.
verilator_build() {
  local dir=$build/verilator
  local start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  sed "s/^module $top(/module ${top}_netlist(/" "$netlist" > "$dir/netlist.v"

  local libraries=()
  for vt in RVT LVT SLVT; do
    for family in AO INVBUF OA SEQ SIMPLE; do
      libraries+=("$(ls "$liberty"/asap7sc7p5t_${family}_${vt}_TT_nldm_*.lib* | head -1)")
    done
  done
  if ! TMPDIR=/tmp yosys -q -l "$dir/cells.log" \
      -p "read_liberty -ignore_miss_func ${libraries[*]}; write_verilog -noattr $dir/cells.v" \
      > /dev/null 2>&1; then
    verilator_failure="cell models not written, see $dir/cells.log"
    return 1
  fi

  # Same options as the RTL runs. The file list leaves out the bound checkers that reach into RTL
  # names and keeps those that see only the top's ports.
  if ! (cd "$root" && verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint \
        -Wno-style --x-initial unique --x-assign unique --timescale 1ns/1ps -j "$jobs" \
        -Mdir "$dir/obj" -o ../sim --top-module "$bench_top" $params \
        "$dir/cells.v" "$dir/netlist.v" -f "$files") > "$dir/build.log" 2>&1 ||
     ! make -C "$dir/obj" -f "V$bench_top.mk" -j "$jobs" OPT_SLOW=-O0 OPT_GLOBAL=-O0 OPT_FAST=-O0 \
        >> "$dir/build.log" 2>&1 || [[ ! -x $dir/sim ]]; then
    verilator_failure="build failed, see $dir/build.log"
    return 1
  fi
  echo "NOTE gate Verilator build $((SECONDS - start))s"
}

# Seed, plusargs and pass rule are those of the RTL run of the same name.
verilator_run() {
  local run=$1 name=$2
  local dir=$build/verilator
  local log=$dir/$run.log
  local start=$SECONDS
  local seed plusargs
  read -r _ _ _ seed plusargs < <(awk -v r="$run" '$1 == r' "$root/dv/tests.list")
  (cd "$root" && timeout 3600 "$dir/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" $plusargs) > "$log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" &&
     ! grep -qE '^(TEST FAILED|%Error|%Fatal)' "$log"; then
    echo "PASS $name ($((SECONDS - start))s)"
  else
    echo "FAIL $name (rc $rc, log $log)"
    grep -E '^(TEST FAILED|ERROR|%Error|%Fatal)' "$log" | head -5 | sed 's/^/    /'
    return 1
  fi
}

# ICARUS
# The stock cell models with their UDPs, which start every flop at X.
x_reset_check() {
  local dir=$build/icarus
  local start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! iverilog -g2012 -o "$dir/sim.vvp" -s "$x_bench" "${x_parameters[@]}" \
      "$root/dv/gate/$x_bench.sv" "${models[@]}" "$stdcell"/asap7sc7p5t_*_RVT_TT_*.v "$netlist" \
      > "$dir/build.log" 2>&1; then
    echo "FAIL $x_name (build failed, see $dir/build.log)"
    return 1
  fi

  # Port width mismatches are only warnings in Icarus, and here they mean a stale bench.
  if grep -qiE 'port .* expects|padding|pruning' "$dir/build.log"; then
    echo "FAIL $x_name (port widths differ from the netlist, see $dir/build.log)"
    return 1
  fi

  local log=$dir/run.log
  timeout 1800 vvp -n "$dir/sim.vvp" > "$log" 2>&1
  local rc=$?
  local verdict
  verdict=$(grep -E "^(PASS|FAIL) $x_name" "$log" | tail -1)
  grep '^ERROR' "$log" | head -5 | sed 's/^/    /'
  if [[ $rc -eq 0 && $verdict == PASS* ]]; then
    echo "$verdict, $((SECONDS - start))s"
  else
    echo "FAIL $x_name (rc $rc, ${verdict:-no verdict}, log $log)"
    return 1
  fi
}

x_reset_check || status=1
verilator_failure=
if verilator_build; then
  for index in "${!runs[@]}"; do
    verilator_run "${runs[index]}" "${verilator_names[index]}" || status=1
  done
else
  for name in "${verilator_names[@]}"; do
    echo "FAIL $name ($verilator_failure)"
  done
  status=1
fi
exit $status
