#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=""
waivers=""
block=bridge
units=""
ids=""
relocate=0
jobs=$(( $(nproc) / 2 ))
(( jobs > 0 )) || jobs=1

while [[ $# -gt 0 ]]; do
  case $1 in
    --units) units=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --waivers) waivers=$2; shift 2 ;;
    --relocate) relocate=1; shift ;;
    --block) block=$2; shift 2 ;;
    *) echo "usage: $0 [--block bridge|home] [--units LIST] [--ids LIST] [--jobs N] [--table FILE] [--waivers FILE] [--relocate]" >&2; exit 2 ;;
  esac
done
case $block in
  bridge)
    [[ -n $table ]] || table=$root/dv/mutants/table.tsv
    [[ -n $waivers ]] || waivers=$root/dv/mutants/waivers.tsv
    equivalent=$root/dv/mutants/equivalent.tsv
    build=${BUILD:-$root/build}/mutants ;;
  home)
    [[ -n $table ]] || table=$root/dv/mutants/home_table.tsv
    [[ -n $waivers ]] || waivers=$root/dv/mutants/home_waivers.tsv
    equivalent=$root/dv/mutants/home_equivalent.tsv
    build=${BUILD:-$root/build}/mutants/home ;;
  *) echo "FAIL mutants: unknown block $block"; exit 1 ;;
esac

if [[ ! -f $table ]]; then
  echo "FAIL mutants: no table $table"
  exit 1
fi
mkdir -p "$build"

# COMPILER CACHE
# The copies compile the same benches as the baseline with one line changed, so
# their C++ goes through ccache when it is installed. The cache is keyed on the
# preprocessed source and flags, so a changed model is always recompiled.
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-${BUILD:-$root/build}/ccache}
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-2G}
fi

# SELECTION
selected=$(awk -F'\t' -v units=",$units," -v ids=",$ids," '
  NR > 1 && $1 != "" {
    if (units != ",," && index(units, "," $8 ",") == 0) next
    if (ids != ",," && index(ids, "," $1 ",") == 0) next
    print $1
  }' "$table")
if [[ -z $selected ]]; then
  echo "FAIL mutants: no rows selected"
  exit 1
fi

# LOCATION
# Other edits move lines, so a row is found by its old text. The text at the row's
# line is used as it is; otherwise the text must occur exactly once in the file.
declare -A line_of=()
declare -A gone_why=()
moved=""
while IFS=$'\t' read -r id file line old; do
  path=$root/$file
  if [[ ! -f $path ]]; then
    gone_why[$id]="$file no longer exists"
    continue
  fi
  if [[ "$(sed -n "${line}p" "$path")" == "$old" ]]; then
    line_of[$id]=$line
    continue
  fi
  mapfile -t found < <(grep -nxF -- "$old" "$path" | cut -d: -f1)
  if (( ${#found[@]} == 1 )); then
    line_of[$id]=${found[0]}
    moved+=" $id"
    echo "$id moved: $file line $line is now line ${found[0]}"
  elif (( ${#found[@]} == 0 )); then
    gone_why[$id]="$file:$line, old text not found"
  else
    gone_why[$id]="$file:$line, old text on lines $(echo "${found[@]}" | tr ' ' ',')"
  fi
done < <(awk -F'\t' -v OFS='\t' 'NR == FNR { want[$1] = 1; next }
  FNR > 1 && ($1 in want) { print $1, $2, $3, $6 }' <(echo "$selected") "$table")
for id in "${!gone_why[@]}"; do
  echo "$id line gone: ${gone_why[$id]}"
done

# RELOCATE
# Rewrites the line column of moved rows and nothing else, then stops.
if (( relocate )); then
  if [[ -n $moved ]]; then
    updated=$(mktemp)
    awk -F'\t' -v OFS='\t' 'NR == FNR { line[$1] = $2; next }
      FNR > 1 && ($1 in line) { $3 = line[$1] } { print }' \
      <(for id in $moved; do printf '%s\t%s\n' "$id" "${line_of[$id]}"; done) "$table" > "$updated"
    cat "$updated" > "$table"
    rm -f "$updated"
  fi
  echo "relocate: $(echo $moved | wc -w) rows moved, ${#gone_why[@]} line gone"
  (( ${#gone_why[@]} == 0 ))
  exit
fi

# WAIVERS
# At most two survivors may be waived, each with a reason.
declare -A waived=()
if [[ -f $waivers ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == id || $id == \#* ]] && continue
    if [[ -z ${reason// /} ]]; then
      echo "FAIL mutants: waiver $id has no reason"
      exit 1
    fi
    waived[$id]=$reason
  done < "$waivers"
fi
if (( ${#waived[@]} > 2 )); then
  echo "FAIL mutants: ${#waived[@]} waivers, at most 2 allowed"
  exit 1
fi

# EQUIVALENT ROWS
# A survivor counts as equivalent only if the eqy proof its row names passes in this
# run. The proofs run beside the copies and are read before the results.
declare -A proof_of=()
declare -A proved=()
if [[ -f $equivalent ]]; then
  while IFS=$'\t' read -r id proof; do
    [[ -z $id || $id == id || $id == \#* ]] && continue
    [[ " $(echo $selected) " == *" $id "* ]] || continue
    if [[ ! -f $root/$proof || $proof != dv/mutants/equiv/$id.eqy ]]; then
      echo "FAIL mutants: equivalence proof $proof of $id is missing"
      exit 1
    fi
    proof_of[$id]=$proof
  done < "$equivalent"
fi
equiv_log=$build/equiv.log
: > "$equiv_log"
equiv_pid=""
if (( ${#proof_of[@]} > 0 )); then
  JOBS=2 "$root/dv/mutants/equiv.sh" "${!proof_of[@]}" > "$equiv_log" 2>&1 &
  equiv_pid=$!
fi

# BASELINE
# Every named run must pass on the unmodified tree, or a kill would mean nothing. It
# uses as many jobs as the copies below, two per copy.
located=$(for id in $selected; do [[ -n ${line_of[$id]:-} ]] && echo "$id"; done)
runs=$(awk -F'\t' 'NR == FNR { want[$1] = 1; next } FNR > 1 && ($1 in want) { print $9 }' \
  <(echo "$located") "$table" | tr ',' '\n' | sed '/^$/d' | sort -u)
regex="^($(echo "$runs" | paste -sd '|'))\$"
: > "$build/base.log"
[[ -z $runs ]] || JOBS=$((jobs * 2)) BUILD=$build/base TESTS=$regex "$root/dv/run_tests.sh" \
  > "$build/base.log" 2>&1
declare -A base_pass=()
while read -r verdict run _; do
  [[ $verdict == PASS ]] && base_pass[$run]=1
done < "$build/base.log"
base_failed=""
for run in $runs; do
  [[ -n ${base_pass[$run]:-} ]] || base_failed+=" $run"
done
rm -rf "$build"/base/test/*/obj

# MUTANT
# Applies one row to a fresh copy of rtl/, dv/ and the Makefile, runs its named
# runs there and writes "id status detail" to the copy's verdict file.
run_mutant() {
  local id=$1 line=$2 root=$3 table=$4 build=$5 base_failed=$6
  local dir=$build/$id
  local file class operator old new unit tests status
  IFS=$'\t' read -r _ file _ class operator old new unit tests status \
    < <(awk -F'\t' -v id="$id" 'FNR > 1 && $1 == id' "$table")

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -a "$root/rtl" "$root/dv" "$root/Makefile" "$dir/"
  verdict() { printf '%s\t%s\t%s\n' "$id" "$1" "$2" > "$dir/verdict"; }

  if [[ "$(sed -n "${line}p" "$dir/$file" 2> /dev/null)" != "$old" ]]; then
    verdict error "$file:$line changed while the copy was made"
    return
  fi

  local run
  if [[ -z $tests ]]; then
    verdict error "no test runs named"
    return
  fi
  for run in ${tests//,/ }; do
    if [[ " $base_failed " == *" $run "* ]]; then
      verdict error "baseline run $run does not pass"
      return
    fi
  done
  MUTANT_NEW=$new awk -v n="$line" 'NR == n { print ENVIRON["MUTANT_NEW"]; next } { print }' \
    "$dir/$file" > "$dir/mutated.sv"
  mv "$dir/mutated.sv" "$dir/$file"
  if [[ "$(sed -n "${line}p" "$dir/$file")" != "$new" ]]; then
    verdict error "could not apply $file:$line"
    return
  fi

  # Two runs at a time per copy, so the default of nproc/2 copies fills the machine.
  JOBS=2 BUILD=$dir/build TESTS="^(${tests//,/|})\$" "$dir/dv/run_tests.sh" > "$dir/run.log" 2>&1
  rm -rf "$dir"/build/test/*/obj "$dir"/build/test/*/sim "$dir"/rtl "$dir"/dv "$dir"/Makefile

  # A wall-clock time-out or a crash without a failure message is no kill.
  local failed="" broken="" reason="" passed=0 named=0 rc log
  for run in ${tests//,/ }; do
    named=$((named + 1))
    if grep -q "^PASS $run " "$dir/run.log"; then
      passed=$((passed + 1))
    elif grep -qE "^X?FAIL $run \(rc [0-9]+" "$dir/run.log"; then
      rc=$(sed -nE "s/^X?FAIL $run \(rc ([0-9]+).*/\1/p" "$dir/run.log" | head -1)
      log=$dir/build/test/$run.log
      if (( rc == 124 )); then
        broken+=" $run(time-out)"
      elif (( rc >= 128 )) && ! grep -qE '^(TEST FAILED|ERROR|%Error|%Fatal)' "$log"; then
        broken+=" $run(rc $rc)"
      else
        failed+=" $run"
        [[ -n $reason ]] || reason=$(grep -m1 -E '^(TEST FAILED|ERROR|%Error|%Fatal)' "$log" | cut -c1-100)
      fi
    elif grep -q "^BUILD FAILED" "$dir/run.log"; then
      verdict no-build "$(grep -m1 '^BUILD FAILED' "$dir/run.log" | cut -d' ' -f3)"
      return
    else
      broken+=" $run(no result)"
    fi
  done

  if [[ -n $failed ]]; then
    verdict killed "by$failed: $reason"
  elif [[ -n $broken ]]; then
    verdict error "could not run$broken"
  elif (( passed == named )); then
    verdict survived "$tests"
  else
    verdict error "no runs"
  fi
}
export -f run_mutant

for id in "${!gone_why[@]}"; do
  mkdir -p "$build/$id"
  printf '%s\t%s\t%s\n' "$id" "line gone" "${gone_why[$id]}" > "$build/$id/verdict"
done
# Copies of the top-level benches take longest to build, so they start first.
ordered=$(awk -F'\t' 'NR == FNR { split($0, field, " "); bench[field[1]] = field[2]; next }
  FILENAME != ARGV[ARGC - 1] { want[$1] = 1; next }
  FNR > 1 && ($1 in want) {
    split($9, named, ",")
    print (bench[named[1]] ~ /^(top|home|system)$/) ? 1 : 0, $1
  }' <(grep -v '^#' "$root/dv/tests.list") <(echo "$located") "$table" | sort -s -k1,1nr | cut -d' ' -f2)
for id in $ordered; do
  printf '%s\0%s\0' "$id" "${line_of[$id]}"
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_mutant "$5" "$6" "$1" "$2" "$3" "$4"' _ \
  "$root" "$table" "$build" "$base_failed"

# PROOFS
if [[ -n $equiv_pid ]]; then
  wait "$equiv_pid"
  cat "$equiv_log"
  for id in "${!proof_of[@]}"; do
    grep -qx "PASS equiv_$id" "$equiv_log" && proved[$id]=${proof_of[$id]}
  done
fi

# RESULTS
killed=0; survived=0; nobuild=0; gone=0; errors=0; unwaived=0; equivalent=0; excused=0
declare -A status_of=()
for id in $selected; do
  if [[ ! -f $build/$id/verdict ]]; then
    echo "$id error no verdict"
    errors=$((errors + 1))
    continue
  fi
  IFS=$'\t' read -r _ status detail < "$build/$id/verdict"
  case $status in
    killed)
      killed=$((killed + 1))
      if [[ -n ${proved[$id]:-} ]]; then
        echo "$id is killed although its proof ${proved[$id]} passed"
        errors=$((errors + 1))
      fi ;;
    survived)
      survived=$((survived + 1))
      if [[ -n ${proved[$id]:-} ]]; then
        detail+=" (proved equivalent: ${proved[$id]})"
        equivalent=$((equivalent + 1))
      elif [[ -n ${waived[$id]:-} ]]; then
        detail+=" (waived: ${waived[$id]})"
        excused=$((excused + 1))
      else
        unwaived=$((unwaived + 1))
      fi ;;
    no-build) nobuild=$((nobuild + 1)) ;;
    "line gone") gone=$((gone + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
  [[ $status == error ]] || status_of[$id]=$status
  [[ " $moved " == *" $id "* ]] && detail+=" (moved to line ${line_of[$id]})"
  printf '%s %-9s %s\n' "$id" "$status" "$detail"
done

# STATUS COLUMN
# The table with this run's statuses goes to the build folder; the committed table
# is only changed by hand, so a run never dirties the tree.
for id in "${!status_of[@]}"; do
  echo "$id	${status_of[$id]}"
done > "$build/status.tsv"
awk -F'\t' -v OFS='\t' 'NR == FNR { status[$1] = $2; next }
  FNR > 1 && ($1 in status) { $10 = status[$1] } { print }' "$build/status.tsv" "$table" \
  > "$build/table.tsv"
echo "statuses written to $build/table.tsv"

rows=$(echo $selected | wc -w)
echo "mutants $block: $rows rows, $killed killed, $survived survived ($equivalent proved equivalent, $excused waived), $nobuild no-build, $gone line gone"
if [[ -n $base_failed ]]; then
  echo "FAIL mutants $block: baseline runs do not pass:$base_failed (see $build/base.log)"
fi
if (( errors > 0 )); then
  echo "FAIL mutants $block: $errors could not be run or contradict their proof"
fi
if (( unwaived > 0 )); then
  echo "FAIL mutants $block: $unwaived survivors neither proved equivalent nor waived"
fi
if (( gone > 0 )); then
  echo "FAIL mutants $block: $gone rows whose line is gone"
fi
if (( nobuild > 0 )); then
  echo "FAIL mutants $block: $nobuild rows that do not build"
fi
if (( errors == 0 && unwaived == 0 && gone == 0 && nobuild == 0 )) && [[ -z $base_failed ]]; then
  echo "PASS mutants $block: $rows rows, $killed killed, $equivalent proved equivalent, $excused waived"
else
  exit 1
fi
