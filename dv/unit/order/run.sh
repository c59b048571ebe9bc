#!/usr/bin/env bash
# run.sh BUILD_DIR CASES
set -u

build=$1
cases=$2
limit=${ORDER_TIMEOUT:-1800}
passed=0
failed=0
declare -A configs=()
# ORDER_CONFIGS keeps the seeds of the configurations it names
wanted=" ${ORDER_CONFIGS:-ref impl wide} "
for config in $wanted; do
  [[ "$config" =~ ^(ref|impl|wide)$ ]] || { echo "order: no such test configuration '$config'"; exit 1; }
done
# a failing case listed in the known-issues file as CONFIG/SEED/CASE is reported but not counted
known_file=$(dirname "$0")/../../tests/known_issues.txt
known_reason() {
  [ -f "$known_file" ] || return 1
  awk -v name="$1" '$1 == "test-order" && $2 == name { $1 = ""; $2 = ""; sub(/^ +/, ""); print; found = 1 } END { exit !found }' "$known_file"
}
known=0
first_fail=()
[ -z "${ORDER_FIRST_FAIL:-}${ILM_FIRST_FAIL:-}" ] || first_fail=(--first-fail)
cover=${ILM_COVERAGE_DIR:-}
if [ -n "$cover" ]; then
  rm -rf "$cover/dat/test-order" "$cover/points/test-order"
  mkdir -p "$cover/dat/test-order" "$cover/points/test-order"
fi

while read -r config seed rest; do
  case "$config" in ''|'#'*) continue ;; esac
  if [[ ! "$config" =~ ^(ref|impl|wide)$ || ! "$seed" =~ ^[0-9]+$ || -n "$rest" ]]; then
    echo "FAIL $cases: cannot parse line '$config $seed $rest'"
    failed=$((failed + 1))
    continue
  fi
  [[ "$wanted" == *" $config "* ]] || continue
  # a mutant run builds a configuration when its first seed comes up
  if [ -n "${ILM_BUILD_ON_DEMAND:-}" ] && [ -z "${configs[$config]:-}" ]; then
    $ILM_BUILD_ON_DEMAND "$build/$config/Vilm_order_tb" || exit 1
  fi
  configs[$config]=1
  log=$build/$config/seed_$seed.log
  counts=()
  [ -z "$cover" ] || counts=("ILM_COVERAGE_DAT=$cover/dat/test-order/${config}_$seed.dat"
    "ILM_COVER_FILE=$cover/points/test-order/${config}_$seed.txt")
  timeout "$limit" env "${counts[@]}" "$build/$config/Vilm_order_tb" "--seed=$seed" "${first_fail[@]}" >"$log" 2>&1
  status=$?
  grep -E "^(PASS|FAIL|figure) |^  error: " "$log" | sed "s/^/$config $seed: /"
  case_passes=$(grep -c "^PASS " "$log")
  case_fails=$(grep -c "^FAIL " "$log")
  passed=$((passed + case_passes))
  failed=$((failed + case_fails))
  while read -r verdict name _; do
    name=${name%:}
    reason=$(known_reason "$config/$seed/$name") || continue
    if [ "$verdict" = FAIL ]; then
      echo "$config $seed: known issue, not counted: $name: $reason"
      failed=$((failed - 1))
      known=$((known + 1))
    else
      echo "$config $seed: $name is listed as a known issue but passed: $reason"
    fi
  done < <(grep -E "^(PASS|FAIL) " "$log")

  # a run that ends without its summary line, or exits non-zero with no failed case, is a failure
  if ! grep -qE "^$case_passes passed, $case_fails failed$" "$log" ||
    { [ "$status" -ne 0 ] && [ "$case_fails" -eq 0 ]; }; then
    if [ "$status" -eq 124 ]; then
      echo "FAIL $config seed $seed: wall-clock limit of $limit s reached (see $log)"
    else
      echo "FAIL $config seed $seed: exited with status $status without a complete summary (see $log)"
    fi
    failed=$((failed + 1))
  elif [ -n "$cover" ] && [ ! -s "$cover/dat/test-order/${config}_$seed.dat" ]; then
    echo "FAIL $config seed $seed: no coverage counts written"
    failed=$((failed + 1))
  fi
  if [ -n "${ORDER_FIRST_FAIL:-}${ILM_FIRST_FAIL:-}" ] && [ "$failed" -gt 0 ]; then
    echo "stopped after the first failing seed"
    echo "$passed passed, $failed failed"
    exit 1
  fi
done <"$cases"

for config in $wanted; do
  if [ -z "${configs[$config]:-}" ]; then
    echo "FAIL $cases: no seed for the $config configuration"
    failed=$((failed + 1))
  fi
done

[ "$known" -eq 0 ] || echo "$known known issues failed as listed in $known_file"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
