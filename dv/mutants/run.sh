#!/usr/bin/env bash
set -euo pipefail
self=$(realpath "$0")
cd "$(dirname "$self")/../.."

table=${MUTANT_TABLE:-dv/mutants/table.tsv}
controls=dv/mutants/controls.tsv
out=build/mutants
# Two mutants run side by side on two cores, each compiling on one, and half the cores run
# mutants on a larger machine, each compiling on two. Verilation and the test run take one core.
cores=$(nproc)
jobs=${MUTANT_JOBS:-$(( cores > 2 ? cores / 2 : 2 ))}
compile_jobs=$(( cores > 2 ? 2 : 1 ))
limit=${MUTANT_TIMEOUT:-1800}
root=$(pwd)
# The top-level harness objects do not depend on the RTL, so every mutant links the unchanged
# tree's. An equivalence row proves the copy against the unchanged tree. A mutant's test stops
# at its first failing run.
shared="TB_LIB_DIR=$root/build/tb/lib MUTANT_GOLD=$root FIRST_FAIL=1 MUTANT=1 VERILATOR_JOBS=$compile_jobs"

# every copy compiles through one ccache, so only the module a mutant changes is compiled again
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache} CCACHE_BASEDIR=$root
fi

# a compile error prints a column, a runtime check does not
build_error=': error: |%Error: Exiting due to|%Error(-[A-Z0-9]+)?: [^ :]+:[0-9]+:[0-9]+: |No rule to make target|command not found'
caught='Assertion failed|%Error: [^ :]+:[0-9]+: |%Fatal: [^ :]+:[0-9]+: |watchdog|\bFAIL|mismatch'
# harness lines that report a crash, a missing result or the wall-clock limit, none of them a kill
not_caught='wall-clock|no result|no such test|no \+seed|exception|no coverage counts'

unset MAKEFLAGS MFLAGS MAKELEVEL

snapshot() {
  rm -rf "$1"
  mkdir -p "$1"
  git ls-files -z -co --exclude-standard | tar --null -T - -cf - | tar -xf - -C "$1"
}

# apply_edit DIR FILE LINE OLD NEW prints the line it changed, or 0 where the text is gone
apply_edit() {
  local dir=$1 file=$2 line
  # the text identifies the line, and the number only breaks ties, so edits above it do not lose it;
  # runs of blanks compare as one, so a realigned line is still found
  export MUTANT_OLD=$4 MUTANT_NEW=$5
  line=$(awk -v n="$3" 'BEGIN { want = ENVIRON["MUTANT_OLD"]; gsub(/[ \t]+/, " ", want) }
    { text = $0; sub(/^[ \t]+/, "", text); gsub(/[ \t]+/, " ", text) }
    text == want { count++; found = NR; if (NR == n) exact = NR }
    END { print exact ? exact : (count == 1 ? found : 0) }' "$dir/$file")
  if [ "$line" -ne 0 ]; then
    awk -v n="$line" 'NR == n { match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["MUTANT_NEW"] } { print }' \
      "$dir/$file" > "$dir/$file.mutant"
    mv "$dir/$file.mutant" "$dir/$file"
  fi
  echo "$line"
}

# an equivalence proof counts only if the same setup refutes each control mutant of its row,
# deliberate test bugs that do change behaviour
controls_refuted() {
  local row=$1 target=$2 id file line old new dir
  [ -f "$controls" ] || return 1
  while IFS=$'\t' read -r id _ file line old new _; do
    dir=$out/$id
    snapshot "$dir"
    [ "$(apply_edit "$dir" "$file" "$line" "$old" "$new")" -ne 0 ] || return 1
    # shellcheck disable=SC2086
    timeout "$limit" make -C "$dir" --no-print-directory $shared $target > "$dir/test.log" 2>&1 && return 1
    grep -q "^refuted " "$dir/test.log" || return 1
  done < <(awk -F'\t' -v row="$row" 'NR > 1 && $2 == row' "$controls")
  awk -F'\t' -v row="$row" 'NR > 1 && $2 == row { found = 1 } END { exit !found }' "$controls"
}

run_one() {
  local id file line old new unit class target enabled dir status
  IFS=$'\t' read -r id file line old new unit class target enabled _ < <(awk -F'\t' -v id="$1" '$1 == id' "$table")
  dir=$out/$id
  snapshot "$dir"

  line=$(apply_edit "$dir" "$file" "$line" "$old" "$new")
  if [ "$line" -eq 0 ]; then
    status=line-gone
  else
    set +e
    # shellcheck disable=SC2086
    timeout "$limit" make -C "$dir" --no-print-directory $shared $target > "$dir/test.log" 2>&1
    local rc=$?
    set -e
    if [ "$enabled" = equivalent ]; then
      # the target is an equivalence proof of the mutant against the unchanged unit
      if [ $rc -eq 0 ] && grep -q "^proved " "$dir/test.log"; then
        if controls_refuted "$id" "$target"; then
          status=proved
        else
          status=control-not-refuted
        fi
      elif [ $rc -eq 124 ]; then
        status=timeout
      else
        status=not-proved
      fi
    elif [ $rc -eq 0 ]; then
      status=survived
    elif [ $rc -eq 124 ]; then
      status=timeout
    elif grep -Eq "$build_error" "$dir/test.log"; then
      status=build-error
    elif grep -E "$caught" "$dir/test.log" | grep -Ev "$not_caught" >/dev/null; then
      status=killed
    else
      status=unclassified
    fi
  fi
  printf '%s\t%s\t%s:%s\t%s\n' "$id" "$status" "$file" "$line" "$target"
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit 0
fi

[ -f "$table" ] || { echo "mutants: $table is missing"; exit 1; }
if [ "$table" = dv/mutants/table.tsv ] && ! { git ls-files --error-unmatch "$table" && git diff --quiet HEAD -- "$table"; } >/dev/null 2>&1; then
  echo "mutants: $table must be committed before a run"
  exit 1
fi
mkdir -p "$out"

mapfile -t enabled < <(awk -F'\t' 'NR > 2 && ($9 == "yes" || $9 == "equivalent") { print $1 }' "$table")
total=$(awk 'NR > 2' "$table" | wc -l)
if [ ${#enabled[@]} -eq 0 ]; then
  echo "mutants: 0 of $total rows enabled, none run"
  exit 0
fi

# base_passed TARGET succeeds where make test has already passed TARGET on this tree: its marker
# is newer than every source, a TB_ONLY test has its own PASS line, and ORDER_CONFIGS keeps a
# subset of the seeds that make test ran
base_passed() {
  local words arg logs
  read -ra words <<<"$1"
  [ -f "build/test/${words[0]}.passed" ] || return 1
  [ -z "$(find rtl dv include formal -type f -newer "build/test/${words[0]}.passed" -print -quit)" ] || return 1
  case ${words[0]} in test-top) logs=build/tb/impl/logs ;; test-top-ref) logs=build/tb/ref/logs ;; *) logs= ;; esac
  for arg in "${words[@]:1}"; do
    case $arg in
      ORDER_FIRST_FAIL=*) ;;
      ORDER_CONFIGS=ref | ORDER_CONFIGS=impl) [ "${words[0]}" = test-order ] || return 1 ;;
      TB_ONLY=*) [ -n "$logs" ] && grep -Eq "^PASS ${arg#TB_ONLY=}( |$)" "$logs/${arg#TB_ONLY=}.result" 2>/dev/null || return 1 ;;
      *) return 1 ;;
    esac
  done
}

# every catching test must pass on the unchanged tree first, in its own build folder, whose
# binaries make test has already built in a CI run
mkdir -p "$out/base"
failed=0
while read -r target; do
  if base_passed "$target"; then
    echo "mutants: '$target' passed in make test of this tree"
    continue
  fi
  # shellcheck disable=SC2086
  if ! timeout "$limit" make --no-print-directory $target > "$out/base/${target// /_}.log" 2>&1; then
    echo "mutants: '$target' fails without a mutant, see $out/base/${target// /_}.log"
    failed=1
  fi
done < <(awk -F'\t' 'NR > 2 && $9 == "yes" { print $8 }' "$table" | sort -u)
[ $failed -eq 0 ] || exit 1

printf '%s\n' "${enabled[@]}" | xargs -P "$jobs" -I{} "$self" --one {} | sort > "$out/results.tsv"
cat "$out/results.tsv"

killed=$(awk -F'\t' '$2 == "killed"' "$out/results.tsv" | wc -l)
proved=$(awk -F'\t' '$2 == "proved"' "$out/results.tsv" | wc -l)
echo "mutants: $killed killed and $proved proved equivalent of ${#enabled[@]} run ($total in table)"
awk -F'\t' '$2 != "killed" && $2 != "proved" { bad = 1 } END { exit bad }' "$out/results.tsv"
