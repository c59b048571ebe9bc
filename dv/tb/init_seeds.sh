#!/usr/bin/env bash
# init_seeds.sh BINARY CASES LOGDIR "SEED..."
set -u

binary=$1
cases=$2
logs=$3
seeds=$4
limit=${TB_TIMEOUT:-1800}

mkdir -p "$logs"
rm -f "$logs"/*.log

run_one() {
  timeout "$limit" "$binary" "+test=$1" "+seed=$2" "+target=test-top-init" "+verilator+seed+$3" \
    "+verilator+rand+reset+2" >"$logs/$1.$3.log" 2>&1
}

while read -r name seed rest; do
  case "$name" in ''|'#'*) continue ;; esac
  for init in $seeds; do
    while [ "$(jobs -rp | wc -l)" -ge "${TB_JOBS:-$(nproc)}" ]; do wait -n; done
    run_one "$name" "$seed" "$init" &
  done
done <"$cases"
wait

# every run must pass and print the same output digests as the first
passed=0
failed=0
while read -r name seed rest; do
  case "$name" in ''|'#'*) continue ;; esac
  reference=
  verdict=PASS
  reason=
  for init in $seeds; do
    log="$logs/$name.$init.log"
    if ! grep -q -E "^PASS $name\$" "$log"; then
      verdict=FAIL
      reason="initial seed $init: $(grep -E "^FAIL $name" "$log" | tail -n 1)"
      [ -n "$reason" ] || reason="initial seed $init: no result"
      break
    fi
    digests=$(grep -E "^output digest " "$log")
    if [ -z "$digests" ]; then
      verdict=FAIL
      reason="initial seed $init: no output digest"
      break
    fi
    if [ -z "$reference" ]; then
      reference=$digests
    elif [ "$digests" != "$reference" ]; then
      verdict=FAIL
      reason="initial seed $init gives other outputs than seed ${seeds%% *}"
      break
    fi
  done
  if [ "$verdict" = PASS ]; then
    echo "PASS $name: same outputs from initial seeds $seeds"
    passed=$((passed + 1))
  else
    echo "FAIL $name: $reason"
    failed=$((failed + 1))
  fi
done <"$cases"
[ "$passed" -gt 0 ] || { echo "no test cases in $cases"; failed=1; }
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
