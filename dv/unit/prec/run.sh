#!/usr/bin/env bash
# run.sh BUILD_DIR CASES
set -u

build=$1
cases=$2
limit=${PREC_TIMEOUT:-1800}
passed=0
failed=0
declare -A configs=()
cover=${ILM_COVERAGE_DIR:-}
if [ -n "$cover" ]; then
  rm -rf "$cover/dat/test-prec" "$cover/points/test-prec"
  mkdir -p "$cover/dat/test-prec" "$cover/points/test-prec"
fi

while read -r config seed rest; do
  case "$config" in ''|'#'*) continue ;; esac
  if [[ ! "$config" =~ ^(ref|impl|wide)$ || ! "$seed" =~ ^[0-9]+$ || -n "$rest" ]]; then
    echo "FAIL $cases: cannot parse line '$config $seed $rest'"
    failed=$((failed + 1))
    continue
  fi
  # a mutant run builds a configuration when its first seed comes up
  if [ -n "${ILM_BUILD_ON_DEMAND:-}" ] && [ -z "${configs[$config]:-}" ]; then
    $ILM_BUILD_ON_DEMAND "$build/$config/Vilm_prec_tb" || exit 1
  fi
  configs[$config]=1
  log=$build/$config/seed_$seed.log
  counts=()
  [ -z "$cover" ] || counts=("ILM_COVERAGE_DAT=$cover/dat/test-prec/${config}_$seed.dat"
    "ILM_COVER_FILE=$cover/points/test-prec/${config}_$seed.txt")
  timeout "$limit" env "${counts[@]}" "$build/$config/Vilm_prec_tb" "--seed=$seed" >"$log" 2>&1
  status=$?
  grep -E "^(PASS|FAIL|figure) |^  error: " "$log" | sed "s/^/$config $seed: /"
  case_passes=$(grep -c "^PASS " "$log")
  case_fails=$(grep -c "^FAIL " "$log")
  passed=$((passed + case_passes))
  failed=$((failed + case_fails))

  # a run that ends without its summary line, or exits non-zero with no failed case, is a failure
  if ! grep -qE "^$case_passes passed, $case_fails failed$" "$log" ||
    { [ "$status" -ne 0 ] && [ "$case_fails" -eq 0 ]; }; then
    if [ "$status" -eq 124 ]; then
      echo "FAIL $config seed $seed: wall-clock limit of $limit s reached (see $log)"
    else
      echo "FAIL $config seed $seed: exited with status $status without a complete summary (see $log)"
    fi
    failed=$((failed + 1))
  elif [ -n "$cover" ] && [ ! -s "$cover/dat/test-prec/${config}_$seed.dat" ]; then
    echo "FAIL $config seed $seed: no coverage counts written"
    failed=$((failed + 1))
  fi
  if [ -n "${ILM_FIRST_FAIL:-}" ] && [ "$failed" -gt 0 ]; then
    echo "stopped after the first failing seed"
    echo "$passed passed, $failed failed"
    exit 1
  fi
done <"$cases"

for config in ref impl wide; do
  if [ -z "${configs[$config]:-}" ]; then
    echo "FAIL $cases: no seed for the $config configuration"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
