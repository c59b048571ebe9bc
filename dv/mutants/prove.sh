#!/usr/bin/env bash
# prove.sh BUILD_DIR UNIT GOLD_TREE
set -uo pipefail

build=$1
unit=$2
gold=$(realpath "$3")
gate=$(pwd)
here=dv/mutants/proof
work=$build/proof/$unit
rm -rf "$work"
mkdir -p "$work"

# prints one verdict line: proved, refuted (the tool reached a verdict other than equivalent) or error
verdict() {
  echo "$1 $unit: $2"
  [ "$1" = proved ]
}

if [ -f "$here/$unit.sby" ]; then
  # a miter of the two module copies, renamed so that both elaborate side by side
  sed "s/^module $unit\\b/module ${unit}_gold/" "$gold/rtl/$unit.sv" > "$work/gold.sv"
  sed "s/^module $unit\\b/module ${unit}_gate/" "$gate/rtl/$unit.sv" > "$work/gate.sv"
  cp rtl/ilm_pkg.sv rtl/ilm_typedef.svh "$here/$unit.sby" "$here/${unit}_miter.sv" "$work/"
  (cd "$work" && sby -f "$unit.sby") > "$work/sby.log" 2>&1
  mapfile -t tasks < <(awk '/^\[tasks\]/ { t = 1; next } /^\[/ { t = 0 } t && NF' "$here/$unit.sby")
  [ ${#tasks[@]} -gt 0 ] || { verdict error "no tasks in $here/$unit.sby"; exit 1; }
  for task in "${tasks[@]}"; do
    result=$(grep -oE "\[${unit}_$task\] DONE \([A-Z]+" "$work/sby.log" | tail -n 1 | sed 's/.*(//')
    case "$task:$result" in
      *:PASS) ;;
      prove:FAIL) verdict refuted "counterexample in $work/${unit}_prove"; exit 1 ;;
      *) verdict error "task $task ended with '${result:-no result}', see $work/sby.log"; exit 1 ;;
    esac
  done
  verdict proved "equivalent to $gold (tasks ${tasks[*]} pass)"
elif [ -f "$here/$unit.ys" ]; then
  # both trees are read whole, from their own implementation file lists
  gold_files=$(grep -v '^+' "$gold/rtl/ilm_impl.f" | sed "s#^#$gold/#" | tr '\n' ' ')
  gate_files=$(grep -v '^+' "$gate/rtl/ilm_impl.f" | sed "s#^#$gate/#" | tr '\n' ' ')
  sed -e "s#\${GOLD_FILES}#$gold_files#" -e "s#\${GATE_FILES}#$gate_files#" \
    -e "s#\${GOLD_ROOT}#$gold#g" -e "s#\${GATE_ROOT}#$gate#g" "$here/$unit.ys" > "$work/$unit.ys"
  yosys -q -l "$work/yosys.log" "$work/$unit.ys" > "$work/yosys.out" 2>&1
  rc=$?
  unproven=$(grep -oE 'Found [0-9]+ unproven \$equiv cells' "$work/yosys.log" | tail -n 1)
  if [ $rc -eq 0 ] && grep -q 'Equivalence successfully proven!' "$work/yosys.log"; then
    verdict proved "equivalent to $gold"
  elif [ -n "$unproven" ] && grep -q 'ERROR: Found [0-9]* unproven' "$work/yosys.log"; then
    verdict refuted "${unproven#Found }"
    exit 1
  else
    verdict error "yosys ended with $rc, see $work/yosys.log"
    exit 1
  fi
else
  verdict error "no proof setup for $unit in $here"
  exit 1
fi
