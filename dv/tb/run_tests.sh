#!/usr/bin/env bash
# run_tests.sh BINARY CASES LOGDIR TARGET
# A case line is a test, its seed and optionally an initial flop seed. A case with an initial seed
# is reported as TEST@INITIAL, which is also its name in the known-issues file.
set -u

binary=$1
cases=$2
logs=$3
target=$4
jobs=${TB_JOBS:-$(nproc)}
limit=${TB_TIMEOUT:-1800}

cover=${ILM_COVERAGE_DIR:-}

mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.result
if [ -n "$cover" ]; then
  rm -rf "$cover/dat/$target" "$cover/points/$target"
  mkdir -p "$cover/dat/$target" "$cover/points/$target"
fi

run_one() {
  local name=$1 seed=$2 init=$3 label=$1 status line counts=() initial=()
  if [ -n "$init" ]; then
    label=$name@$init
    initial=("+verilator+seed+$init" "+verilator+rand+reset+2")
  fi
  local log="$logs/$label.log"
  [ -z "$cover" ] || counts=("ILM_COVERAGE_DAT=$cover/dat/$target/$label.dat" "ILM_COVER_FILE=$cover/points/$target/$label.txt")
  timeout "$limit" env "${counts[@]}" "$binary" "+test=$name" "+seed=$seed" "+target=$target" "${initial[@]}" \
    >"$log" 2>&1
  status=$?
  line=$(grep -E "^(PASS|FAIL) $name" "$log" | tail -n 1)
  [ -z "$line" ] || [ "$label" = "$name" ] || line="${line%%" $name"*} $label${line#*" $name"}"
  if [ -z "$line" ]; then
    if [ "$status" -eq 124 ]; then
      line="FAIL $label: wall-clock limit of $limit s reached"
    else
      line="FAIL $label: exited with status $status and no result (see $log)"
    fi
  elif [ "$status" -ne 0 ] && [ "${line#PASS}" != "$line" ]; then
    line="FAIL $label: exited with status $status after PASS (see $log)"
  elif [ -n "$cover" ] && [ "${line#PASS}" != "$line" ] && [ ! -s "$cover/dat/$target/$label.dat" ]; then
    line="FAIL $label: no coverage counts written"
  elif grep -q "RTL assertion failed" <<<"$line"; then
    line="$line: $(grep -m 1 -o 'Assertion failed in [^:]*' "$log")"
  fi
  { grep -E "^figure " "$log" | sed "s/^figure /  $label: /"; echo "$line"; } >"$logs/$label.result"
}

names=()
while read -r name seed init rest; do
  case "$name" in ''|'#'*) continue ;; esac
  names+=("$name${init:+@$init}")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$name" "$seed" "$init" &
done <"$cases"
wait

# a failing test listed in the known-issues file is reported but does not fail the target
known_file=$(dirname "$0")/../tests/known_issues.txt
known_reason() {
  [ -f "$known_file" ] || return 1
  awk -v target="$target" -v name="$1" '$1 == target && $2 == name { $1 = ""; $2 = ""; sub(/^ +/, ""); print; found = 1 } END { exit !found }' "$known_file"
}

passed=0
failed=0
known=0
for name in "${names[@]}"; do
  if [ -f "$logs/$name.result" ]; then
    grep -v -E "^(PASS|FAIL) " "$logs/$name.result"
    line=$(grep -E "^(PASS|FAIL) " "$logs/$name.result")
  else
    line="FAIL $name: no result"
  fi
  echo "$line"
  if reason=$(known_reason "$name"); then
    case "$line" in
      PASS*) echo "  $name is listed as a known issue but passed: $reason" ;;
      *) echo "  known issue, not counted: $reason"; known=$((known + 1)); continue ;;
    esac
  fi
  case "$line" in PASS*) passed=$((passed + 1)) ;; *) failed=$((failed + 1)) ;; esac
done
[ ${#names[@]} -gt 0 ] || { echo "no test cases in $cases"; failed=1; }
echo "$known known issues failed as listed in $known_file"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
