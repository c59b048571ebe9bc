#!/usr/bin/env bash
# sweep_seeds.sh BINARY CASES LOGDIR TARGET "SEED..."
set -u

binary=$1
cases=$2
logs=$3
target=$4
seeds=$5
jobs=${TB_JOBS:-$(nproc)}
limit=${TB_TIMEOUT:-1800}

mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.status

command_of() {
  echo "$binary +test=$1 +seed=$2 +target=$target +verilator+seed+$3 +verilator+rand+reset+2"
}

run_one() {
  timeout "$limit" "$binary" "+test=$1" "+seed=$2" "+target=$target" "+verilator+seed+$3" \
    "+verilator+rand+reset+2" >"$logs/$1@$3.log" 2>&1
  echo "$?" >"$logs/$1@$3.status"
}

echo "initial seeds: $seeds"
while read -r name seed init rest; do
  case "$name" in ''|'#'*) continue ;; esac
  # a case that names its own initial seed already runs in the suite
  [ -z "$init" ] || continue
  for sweep in $seeds; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    run_one "$name" "$seed" "$sweep" &
  done
done <"$cases"
wait

passed=0
failed=0
while read -r name seed init rest; do
  case "$name" in ''|'#'*) continue ;; esac
  [ -z "$init" ] || continue
  for sweep in $seeds; do
    log="$logs/$name@$sweep.log"
    status=$(cat "$logs/$name@$sweep.status" 2>/dev/null || echo none)
    if grep -q -E "^PASS $name\$" "$log" && [ "$status" = 0 ]; then
      passed=$((passed + 1))
      continue
    fi
    line=$(grep -E "^FAIL $name" "$log" | tail -n 1)
    if [ -z "$line" ]; then
      if [ "$status" = 124 ]; then
        line="FAIL $name: wall-clock limit of $limit s reached"
      else
        line="FAIL $name: exited with status $status and no result"
      fi
    fi
    echo "${line/#"FAIL $name"/"FAIL $name@$sweep"}"
    echo "  repeat: $(command_of "$name" "$seed" "$sweep")"
    echo "  case line: $name $seed $sweep"
    failed=$((failed + 1))
  done
done <"$cases"
[ $((passed + failed)) -gt 0 ] || { echo "no test cases in $cases"; failed=1; }
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
