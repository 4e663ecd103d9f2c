#!/usr/bin/env bash
# Proves mutant rows equivalent to the design with eqy, one proof per file in dv/mutants/equiv/.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/equiv
jobs=${JOBS:-2}
ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  for proof in "$root"/dv/mutants/equiv/*.eqy; do
    ids+=("$(basename "$proof" .eqy)")
  done
fi
if ! command -v eqy > /dev/null 2>&1; then
  echo "FAIL equiv: eqy not found"
  exit 1
fi

status=0
for id in "${ids[@]}"; do
  proof=$root/dv/mutants/equiv/$id.eqy
  # A row of the home's table is read against the home's file list.
  row="" filelist=""
  for block in table:mkc_iocu home_table:mkc_home; do
    row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/${block%%:*}.tsv")
    filelist=$root/rtl/${block#*:}.f
    [[ -z $row ]] || break
  done
  if [[ ! -f $proof || -z $row ]]; then
    echo "FAIL equiv_$id (no proof file or no table row)"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ file _ _ _ old new _ <<< "$row"

  # MUTATED COPY
  # The row's old text must occur exactly once, as the mutant runs require.
  work=$build/$id
  rm -rf "$work"
  mkdir -p "$work/gate"
  cp -r "$root/rtl" "$work/gate/"
  if ! python3 - "$work/gate/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:]
lines = open(path).read().split("\n")
hits = [i for i, line in enumerate(lines) if line == old]
if len(hits) != 1:
    sys.exit(1)
lines[hits[0]] = new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "FAIL equiv_$id (old text not found once in $file)"
    status=1
    continue
  fi
  grep -v '^#' "$filelist" | sed "s|^|$root/|" > "$work/gold.f"
  grep -v '^#' "$filelist" | sed "s|^|$work/gate/|" > "$work/gate.f"
  cp "$proof" "$work/$id.eqy"

  # PROOF
  if (cd "$work" && eqy -f "$id.eqy" -j "$jobs" > eqy.log 2>&1) \
      && grep -q "DONE (PASS" "$work/eqy.log"; then
    echo "PASS equiv_$id"
  else
    echo "FAIL equiv_$id (log in $work/eqy.log)"
    status=1
  fi
done
exit $status
