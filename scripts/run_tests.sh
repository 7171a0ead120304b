#!/usr/bin/env bash
# Runs every bench of dv/tests.list in parallel, the model's pytest suite and the
# register header check, and prints one "N passed, N failed" line. A run listed
# in dv/known_failures.list is still run. It counts as a known issue only when
# its log fails exactly as its rows say, and its unexpected pass is reported too.
set -uo pipefail
jobs=4
while [ $# -gt 0 ]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    # every bench built with coverage (scripts/coverage.py merges the data)
    --coverage) export COVERAGE=1; shift ;;
    *) echo "run_tests.sh: unknown option $1"; exit 1 ;;
  esac
done
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=${BUILD_DIR:-$root/build}/results
durations=${BUILD_DIR:-$root/build}/durations
rm -rf "$out"
mkdir -p "$out"

# A line is "bench seed [plusargs]"; the label names the run in the results.
# +reference=LABEL names the run whose figures a fault test compares against.
# That run goes first, and the fault test starts once it has passed, with the
# path of its figures. The argument is left out of the label.
grep -v '^\s*#' dv/tests.list | awk 'NF >= 2' >"$out/list"
label() { echo "$*" | sed 's/ +reference=[^ ]*//; s/+test=//; s/ *$//; s/[ +=]/./g'; }
reference_of() { grep -o '+reference=[^ ]*' <<<"$*" | cut -d= -f2; }
export -f label
export out root

# With coverage, the runs of dv/coverage/plain.list run on a bench built
# without it. They reach no point that the rest of the suite misses, and
# coverage makes a top run about 3.5 times as long. COVERAGE_EVERY_RUN=1 builds
# every run with coverage.
plain_list=
if [ -n "${COVERAGE:-}" ] && [ -z "${COVERAGE_EVERY_RUN:-}" ] && [ -f dv/coverage/plain.list ]; then
  plain_list=$(grep -v '^\s*#' dv/coverage/plain.list | awk 'NF {print $1}')
fi
plain() { [ -n "$plain_list" ] && grep -qx -- "$1" <<<"$plain_list"; }
variant() { if plain "$(label "$@")"; then echo "$1.plain"; else echo "$1"; fi; }

# Runs start longest first, by the seconds each took in the last run here, so
# that a long run does not start last and leave the other jobs idle. A
# reference run counts with its longest dependent run, which cannot start
# before it ends. Runs with no recorded time go first, in the order of
# dv/tests.list, which lists the benches longest first as well.
touch "$durations"
declare -A seconds=()
while read -r line; do
  tag=$(label $line)
  time=$(awk -v t="$tag" '$1 == t {print $2}' "$durations")
  seconds[$tag]=${time:-999999}
done <"$out/list"
declare -A after=()
while read -r line; do
  reference=$(reference_of $line)
  [ -n "$reference" ] || continue
  tag=$(label $line)
  [ "${after[$reference]:-0}" -ge "${seconds[$tag]}" ] || after[$reference]=${seconds[$tag]}
done <"$out/list"
while read -r line; do
  tag=$(label $line)
  echo "$((seconds[$tag] + ${after[$tag]:-0})) $line"
done <"$out/list" | awk '{s = $1; $1 = ""; printf "%d %06d%s\n", s, NR, $0}' |
  sort -k1,1nr -k2,2n | cut -d' ' -f3- >"$out/order"

# the model's tests take one of the jobs until they end
pids=()
model_pid=
if [ -d dv/model/tests ]; then
  (cd dv/model && python3 -m pytest -q -p no:cacheprovider tests) >"$out/model.log" 2>&1 &
  model_pid=$!
  pids+=($model_pid)
fi

# One job a run. A bench is built once, as a job of its own, before its first
# run, and its runs wait for the build while the jobs go to runs of benches
# that are built. So the top model's build starts first and the unit benches
# run beside it instead of the other jobs waiting on its lock.
run_one() {
  local name=$1 seed=$2
  shift 2
  local args="$*"
  local tag reference
  tag=$(label "$name" "$seed" "$args")
  reference=$(reference_of "$args")
  if [ -n "$reference" ]; then
    args=${args/+reference=$reference/+reference=$out/runs/$reference/reference.txt}
  fi
  local build=$name
  plain "$tag" && { build=$name.plain; unset COVERAGE; }
  local start=$SECONDS
  if [ "$(cat "$out/build.$build.rc")" != 0 ]; then
    cat "$out/build.$build.log" >"$out/$tag.log"
    echo fail >"$out/$tag.result"
  elif [ -n "$reference" ] && [ "$(cat "$out/$reference.result" 2>/dev/null)" != pass ]; then
    echo "FAIL: the reference run $reference did not pass" >"$out/$tag.log"
    echo fail >"$out/$tag.result"
  elif RUN_DIR="$out/runs/$tag" SIM_ARGS="$args" scripts/run_unit.sh "$name" "$seed" >"$out/$tag.log" 2>&1; then
    echo pass >"$out/$tag.result"
  else
    echo fail >"$out/$tag.result"
  fi
  echo "$tag $((SECONDS - start))" >"$out/$tag.time.part"
  mv "$out/$tag.time.part" "$out/$tag.time"
}
build_one() {
  local build=$1
  [ "$build" = "${build%.plain}" ] || unset COVERAGE
  BUILD_ONLY=1 scripts/run_unit.sh "${build%.plain}" >"$out/build.$build.log" 2>&1
  # the file appears whole, as the loop below takes its presence for the end
  echo $? >"$out/build.$build.rc.part"
  mv "$out/build.$build.rc.part" "$out/build.$build.rc"
}

# a reference missing from the list would hold its runs back for ever
listed=$(while read -r line; do label $line; done <"$out/list")
while read -r line; do
  reference=$(reference_of $line)
  if [ -n "$reference" ] && ! grep -qx -- "$reference" <<<"$listed"; then
    echo "FAIL: the reference run $reference is not in dv/tests.list" >"$out/$(label $line).log"
    continue
  fi
  echo "$line"
done <"$out/order" >"$out/order.runnable"

mapfile -t pending <"$out/order.runnable"
declare -A built=()
while [ ${#pending[@]} -gt 0 ] || [ ${#pids[@]} -gt 0 ]; do
  # the first run in order whose bench is built, or else the build of the
  # first bench not yet started
  pick=
  if [ ${#pids[@]} -lt "$jobs" ]; then
    for i in "${!pending[@]}"; do
      name=$(variant ${pending[$i]})
      reference=$(reference_of "${pending[$i]}")
      if [ -n "$reference" ] && [ ! -f "$out/$reference.time" ]; then
        continue
      elif [ -z "${built[$name]:-}" ]; then
        built[$name]=building
        build_one "$name" &
        pids+=($!)
        pick=build
        break
      elif [ -f "$out/build.$name.rc" ]; then
        run_one ${pending[$i]} &
        pids+=($!)
        unset "pending[$i]"
        pick=run
        break
      fi
    done
  fi
  if [ -z "$pick" ] && [ ${#pids[@]} -eq 0 ]; then
    echo "run_tests.sh: runs left waiting on a reference that will not run: ${pending[*]}"
    break
  fi
  if [ -z "$pick" ]; then
    wait -n "${pids[@]}" 2>/dev/null
    alive=()
    for pid in "${pids[@]}"; do
      kill -0 "$pid" 2>/dev/null && alive+=("$pid")
    done
    pids=("${alive[@]}")
  fi
done
cat "$out"/*.time >"$durations" 2>/dev/null

# Failure lines of a run log, as the benches, Verilator and check_packets.py
# print them. A line that only counts the errors is left out, and it must not
# count more than the failure lines above it, since benches stop printing after
# their first 10 to 30.
failure_lines='^TEST FAILED|^ERROR|^MISMATCH|^[A-Z ]*MISS|%Error|%Fatal|[Aa]ssertion.* failed|^Traceback|Segmentation fault|core dumped'
count_line='^TEST FAILED(: .*)?: [0-9]+ errors$'
rows_of() { grep -v '^\s*#' dv/known_failures.list 2>/dev/null | awk -v t="$1" '$1 == t'; }

# A listed run is a known issue when its simulation reached $finish or $stop,
# every failure line matches the pattern of one of its rows and every row
# matches a line. Prints what does not fit.
known_issue() {
  local log=$out/runs/$1/run.log patterns lines unlisted rc=0
  if rows_of "$1" | grep -vE '^[^ ]+ +/[^/]+/( |$)'; then
    echo "    rows not of the form LABEL /PATTERN/ REASON"
    return 1
  fi
  patterns=$(rows_of "$1" | sed 's|^[^ ]* */\([^/]*\)/.*|\1|')
  if [ ! -f "$log" ] || ! grep -qE 'Verilog \$(finish|stop)' "$log"; then
    echo "    the simulation did not end (no build, a failed reference or a crash)"
    return 1
  fi
  lines=$(grep -E "$failure_lines" "$log" | grep -vE "$count_line")
  while read -r pattern; do
    grep -qE -- "$pattern" <<<"$lines" || { echo "    the row /$pattern/ matches no failure line"; rc=1; }
  done <<<"$patterns"
  unlisted=$(grep -vE -f <(echo "$patterns") <<<"$lines" | grep .) &&
    { sed 's/^/    not listed: /' <<<"$unlisted"; rc=1; }
  awk -v failure="$failure_lines" -v count="$count_line" '
    $0 ~ count { n = $0; sub(/ errors$/, "", n); sub(/.* /, "", n)
                 if (n + 0 > seen) { print "    " n " errors, " seen " printed"; bad = 1 }; next }
    $0 ~ failure { seen++ }
    END { exit bad }' "$log" || rc=1
  return $rc
}

passed=0
failed=0
known=0
while read -r name seed args; do
  tag=$(label "$name" "$seed" "$args")
  result=$(cat "$out/$tag.result" 2>/dev/null || echo fail)
  rows=$(rows_of "$tag")
  reason=$(sed 's|^[^ ]* */[^/]*/ *||' <<<"$rows" | paste -sd' ')
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    echo "PASS $tag${rows:+ (listed as a known issue, now passes)}"
  elif [ -n "$rows" ] && mismatch=$(known_issue "$tag"); then
    known=$((known + 1))
    echo "KNOWN ISSUE $tag: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $tag${rows:+ (listed as a known issue, but fails otherwise)}"
    [ -z "$rows" ] || echo "${mismatch}"
    tail -15 "$out/$tag.log" | sed 's/^/    /'
  fi
done <"$out/list"

# model tests
if [ -n "$model_pid" ]; then
  wait "$model_pid" 2>/dev/null
  summary=$(tail -1 "$out/model.log")
  mp=$(grep -o '[0-9]* passed' <<<"$summary" | awk '{print $1}')
  mf=$(grep -o '[0-9]* failed\|[0-9]* error' <<<"$summary" | awk '{s += $1} END {print s + 0}')
  mx=$(grep -o '[0-9]* xfailed' <<<"$summary" | awk '{print $1}')
  if [ -z "$mp" ] && [ "$mf" = 0 ]; then
    echo "FAIL model tests: no result line"
    tail -20 "$out/model.log"
    mf=1
  fi
  echo "model tests: $summary"
  passed=$((passed + ${mp:-0}))
  failed=$((failed + mf))
  known=$((known + ${mx:-0}))
fi

# register header against the specification
if python3 dv/regs/check_regs.py >"$out/regs.log" 2>&1; then
  passed=$((passed + 1))
  echo "PASS register header: $(tail -1 "$out/regs.log")"
else
  failed=$((failed + 1))
  echo "FAIL register header"
  cat "$out/regs.log"
fi

echo "known issues: $known failing cases, listed in the README"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ]
