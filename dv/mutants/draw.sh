#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
count=${1:-30}
here=dv/mutants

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
{
  grep -P '\tcontrol\t' <<< "$pool" | shuf -n $(( count / 2 )) --random-source="$seed" || true
  grep -P '\tdatapath\t' <<< "$pool" | shuf -n $(( count - count / 2 )) --random-source="$seed" || true
} | python3 $here/faults.py rows "$next_id" >> "$table"

echo "$table: $(awk 'NR > 2' "$table" | wc -l) rows"
