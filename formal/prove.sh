#!/usr/bin/env bash
# prove.sh PROOF.sby WORK_DIR
set -u

sby_file=$(cd "$(dirname "$1")" && pwd)/$(basename "$1")
work=$(mkdir -p "$2" && cd "$2" && pwd)
proof=$(basename "$sby_file" .sby)
limit=${FORMAL_TIMEOUT:-600}

# sby resolves its file list from the folder it runs in
cd "$(dirname "$sby_file")"
rm -rf "$work/run"
timeout "$limit" sby -f -d "$work/run" "$sby_file" >"$work/sby.log" 2>&1
code=$?

status=$(awk '{ print $1 }' "$work/run/status" 2>/dev/null)
mode=$(awk '$1 == "mode" { print $2 }' "$sby_file")
depth=$(awk '$1 == "depth" { print $2 }' "$sby_file")
engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$sby_file")
asserts=$(grep -c 'cell \$assert' "$work/run/model/design_prep.il" 2>/dev/null)

if [ "$code" -ne 0 ] || [ "${status:-NONE}" != "PASS" ] || [ -z "$asserts" ] || [ "$asserts" -eq 0 ]; then
  echo "FAIL $proof: sby status ${status:-NONE}, exit code $code"
  grep -E "failed assertion|summary|ERROR" "$work/sby.log" | sed 's/^/  /'
  exit 1
fi

if [ "$mode" = prove ] && grep -q "successful proof by k-induction" "$work/sby.log"; then
  reach="unbounded, k-induction with k = $depth"
elif [ "$mode" = prove ]; then
  reach="unbounded"
else
  reach="bounded to depth $depth only"
fi

# any assumption beyond the reset of the first step must name the proof that discharges it
source=$(awk '/^# assumptions are proved by / { print $NF }' "$sby_file")
# or by concurrent assertions of the RTL, which run in every top-level test
asserted=$(sed -n 's/^# assumptions are asserted by //p' "$sby_file")
assumed=$(grep 'cell \$assume' "$work/run/model/design_prep.il" | sed 's/.*\\//' | grep -v '^_witness_' | sort)
if [ -n "$assumed" ] && [ -z "$source" ] && [ -z "$asserted" ]; then
  echo "FAIL $proof: assumptions that no proof discharges"
  echo "$assumed" | sed 's/^/  /'
  exit 1
fi
for name in $(echo "$asserted" | grep -o 'ilm_[a-z0-9_]*'); do
  if ! grep -q "^ *$name :" ../rtl/*.sv; then
    echo "FAIL $proof: no RTL assertion $name"
    exit 1
  fi
done

echo "PASS $proof: $asserts assertions proved, $reach ($engine)"
grep 'cell \$assert' "$work/run/model/design_prep.il" | sed 's/.*\\//' | sort |
  while read -r name; do echo "  $name: proved, $reach ($engine)"; done

if [ -n "$assumed" ] && [ -n "$source" ]; then
  echo "$assumed" | while read -r name; do echo "  $name: assumed, proved by $source"; done
elif [ -n "$assumed" ]; then
  echo "$assumed" | while read -r name; do
    echo "  $name: assumed, asserted in the top-level tests by $asserted"
  done
fi
