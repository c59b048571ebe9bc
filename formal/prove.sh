#!/usr/bin/env bash
# prove.sh PROOF.sby WORK_DIR
set -u

sby_file=$(cd "$(dirname "$1")" && pwd)/$(basename "$1")
work=$(mkdir -p "$2" && cd "$2" && pwd)
proof=$(basename "$sby_file" .sby)
limit=${FORMAL_TIMEOUT:-600}

# a file with a [tasks] section runs every task, each in a folder of its own
tasks=$(awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next } in_tasks && NF { print $1 }' "$sby_file")

# sby resolves its file list from the folder it runs in
cd "$(dirname "$sby_file")"
rm -rf "$work"/run "$work"/run_*
if [ -n "$tasks" ]; then
  timeout "$limit" sby -f --prefix "$work/run" "$sby_file" >"$work/sby.log" 2>&1
else
  timeout "$limit" sby -f -d "$work/run" "$sby_file" >"$work/sby.log" 2>&1
fi
code=$?

mode=$(awk '$1 == "mode" { print $2 }' "$sby_file")
depth=$(awk '$1 == "depth" { print $2 }' "$sby_file")
engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$sby_file")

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
for name in $(echo "$asserted" | grep -o 'ilm_[a-z0-9_]*'); do
  if ! grep -q "^ *$name :" ../rtl/*.sv; then
    echo "FAIL $proof: no RTL assertion $name"
    exit 1
  fi
done

# check_run RUN_DIR LABEL checks one run and lists what it proved
check_run() {
  local run=$1 label=$2 status asserts assumed
  status=$(awk '{ print $1 }' "$run/status" 2>/dev/null)
  asserts=$(grep -c 'cell \$assert' "$run/model/design_prep.il" 2>/dev/null)
  if [ "$code" -ne 0 ] || [ "${status:-NONE}" != "PASS" ] || [ -z "$asserts" ] || [ "$asserts" -eq 0 ]; then
    echo "FAIL $label: sby status ${status:-NONE}, exit code $code"
    grep -E "failed assertion|summary|ERROR" "$work/sby.log" | sed 's/^/  /'
    return 1
  fi
  assumed=$(grep 'cell \$assume' "$run/model/design_prep.il" | sed 's/.*\\//' | grep -v '^_witness_' | sort)
  if [ -n "$assumed" ] && [ -z "$source" ] && [ -z "$asserted" ]; then
    echo "FAIL $label: assumptions that no proof discharges"
    echo "$assumed" | sed 's/^/  /'
    return 1
  fi

  echo "PASS $label: $asserts assertions proved, $reach ($engine)"
  grep 'cell \$assert' "$run/model/design_prep.il" | sed 's/.*\\//' | sort |
    while read -r name; do echo "  $name: proved, $reach ($engine)"; done

  if [ -n "$assumed" ] && [ -n "$source" ]; then
    echo "$assumed" | while read -r name; do echo "  $name: assumed, proved by $source"; done
  elif [ -n "$assumed" ]; then
    echo "$assumed" | while read -r name; do
      echo "  $name: assumed, asserted in the top-level tests by $asserted"
    done
  fi
}

failed=0
if [ -n "$tasks" ]; then
  for task in $tasks; do
    check_run "$work/run_$task" "$proof $task" || failed=1
  done
else
  check_run "$work/run" "$proof" || failed=1
fi
exit $failed
