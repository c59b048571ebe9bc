#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
here=dv/mutants
# --per-file draws one line in each named file, else COUNT lines across every unit
files=()
if [ "${1:-}" = --per-file ]; then
  shift
  files=("$@")
  count=${#files[@]}
else
  count=${1:-30}
fi

if [ ! -f "$table" ]; then
  {
    echo "# deliberate test bugs, one line each, applied by run.sh to a copy of the tree and never to rtl/"
    printf 'id\tfile\tline\told\tnew\tunit\tclass\tcatching_test\tenabled\n'
  } > "$table"
fi

# later draws skip drawn lines and get their own seed, and ids of rows that left are not reused
mapfile -t drawn < <(awk -F'\t' 'NR > 2 { print $2 ":" $3 }' "$table")
next_id=$({
  cut -f1 "$table"
  git log -p --format= -- "$table" 2>/dev/null | grep -oE '^[-+]m[0-9]+' | tr -d '+-' || true
} | grep -oE '^m[0-9]+$' | tr -d m | sort -n | tail -1 | awk '{ print $1 + 1 } END { if (!NR) print 1 }')
seed=$(mktemp)
trap 'rm -f "$seed"' EXIT
python3 -c "import random, sys; sys.stdout.buffer.write(random.Random($next_id).randbytes(1 << 20))" > "$seed"

pool=$(python3 $here/faults.py candidates "${drawn[@]}")

draw_per_file() {
  local file lines control=0 class
  local -a both=()
  # a file with lines of one class only draws that class, and the shuffled rest make up half control
  for file in "${files[@]}"; do
    lines=$(grep -P "^\Q$file\E:" <<< "$pool" || true)
    [ -n "$lines" ] || { echo "draw: no candidate line in $file" >&2; exit 1; }
    if ! grep -qP '\tdatapath\t' <<< "$lines"; then
      control=$(( control + 1 ))
    elif grep -qP '\tcontrol\t' <<< "$lines"; then
      both+=("$file")
    fi
  done
  mapfile -t both < <(printf '%s\n' "${both[@]}" | shuf --random-source="$seed")
  for file in "${files[@]}"; do
    lines=$(grep -P "^\Q$file\E:" <<< "$pool")
    if ! grep -qP '\tcontrol\t' <<< "$lines"; then
      class=datapath
    elif ! grep -qP '\tdatapath\t' <<< "$lines"; then
      class=control
    else
      class=datapath
      for index in "${!both[@]}"; do
        if [ "${both[$index]}" = "$file" ] && [ $(( control + index )) -lt $(( count / 2 )) ]; then
          class=control
        fi
      done
    fi
    grep -P "\t$class\t" <<< "$lines" | shuf -n 1 --random-source="$seed"
  done
}

if [ ${#files[@]} -gt 0 ]; then
  picks=$(draw_per_file)
else
  picks=$(
    grep -P '\tcontrol\t' <<< "$pool" | shuf -n $(( count / 2 )) --random-source="$seed" || true
    grep -P '\tdatapath\t' <<< "$pool" | shuf -n $(( count - count / 2 )) --random-source="$seed" || true
  )
fi
python3 $here/faults.py rows "$next_id" <<< "$picks" >> "$table"

echo "$table: $(awk 'NR > 2' "$table" | wc -l) rows"
