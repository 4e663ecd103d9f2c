#!/usr/bin/env bash
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
count=30
units=""
block=bridge
table=""
dry=0
seed="mkc mutant draw"

while [[ $# -gt 0 ]]; do
  case $1 in
    --count) count=$2; shift 2 ;;
    --units) units=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    --block) block=$2; shift 2 ;;
    --dry) dry=1; shift ;;
    *) echo "usage: $0 [--block bridge|home] [--count N] [--units LIST] [--table FILE] [--dry]" >&2; exit 2 ;;
  esac
done
# The home's rows are named h001 and up, so they never share a run folder with the bridge's.
case $block in
  bridge) prefix=m; [[ -n $table ]] || table=$here/table.tsv ;;
  home) prefix=h; [[ -n $table ]] || table=$here/home_table.tsv ;;
  *) echo "draw: unknown block $block" >&2; exit 2 ;;
esac
if ! [[ $count =~ ^[1-9][0-9]*$ ]]; then
  echo "draw: --count must be a positive number" >&2
  exit 2
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# CANDIDATES
# Lines already in the table are left out, so a later draw only adds rows.
python3 "$here/candidates.py" --root "$root" --seed "$seed" --table "$table" --units "$units" \
  --block "$block" > "$work/candidates.tsv"

# DRAW
# Half of the rows come from each class. The random source is a keystream from a
# fixed seed string, so the same tree and table always give the same draw.
for class in control data; do
  if [[ $class == control ]]; then
    wanted=$(( (count + 1) / 2 ))
  else
    wanted=$(( count / 2 ))
  fi
  openssl enc -aes-256-ctr -pass pass:"$seed $class" -nosalt -md sha256 < /dev/zero 2> /dev/null \
    | head -c 1048576 > "$work/random.$class"
  awk -F'\t' -v class=$class '$3 == class' "$work/candidates.tsv" > "$work/$class.tsv"
  available=$(wc -l < "$work/$class.tsv")
  if (( available < wanted )); then
    echo "draw: only $available $class lines left, $wanted wanted" >&2
    exit 1
  fi
  shuf -n "$wanted" --random-source="$work/random.$class" "$work/$class.tsv" >> "$work/drawn.tsv"
done

# APPEND
# Ids continue after the highest one in the table; existing rows are never rewritten.
# A dry draw prints the rows it would append and leaves the table alone.
if (( dry )); then
  table_copy=$work/table.tsv
  [[ ! -f $table ]] || cp "$table" "$table_copy"
  table=$table_copy
fi
if [[ ! -s $table ]]; then
  mkdir -p "$(dirname "$table")"
  printf 'deliberate test bug\tfile\tline\tclass\toperator\told\tnew\tunit\ttests\tstatus\n' > "$table"
fi
last=$(awk -F'\t' -v prefix=$prefix 'NR > 1 && $1 ~ "^" prefix "[0-9]+$" { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
sort -t $'\t' -k1,1 -k2,2n "$work/drawn.tsv" \
  | awk -F'\t' -v OFS='\t' -v last="$last" -v prefix=$prefix '{ printf "%s%03d\t%s\t\n", prefix, last + NR, $0 }' >> "$table"
if (( dry )); then
  tail -n "$count" "$table"
  exit 0
fi
echo "draw: $count rows appended to $table ($prefix$(printf '%03d' $((last + 1)))..$prefix$(printf '%03d' $((last + count))))"
