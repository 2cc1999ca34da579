#!/usr/bin/env bash
# ============================================================================
# run.sh : run every mutant of the table against its test
# ============================================================================
# Usage: dv/mutants/run.sh [--record] [--killed-only] [ID ...]
#   --record      writes the results back into the table's result column
#   --killed-only runs only the rows recorded as killed

set -u

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
TABLE=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
OUT=${MUTANT_BUILD:-build/mutants}
JOBS=${MUTANT_JOBS:-2}
CC_JOBS=${MUTANT_CC_JOBS:-3}
BUILD_TIMEOUT=${MUTANT_BUILD_TIMEOUT:-1200}
RUN_TIMEOUT=${MUTANT_RUN_TIMEOUT:-900}
CXX_OPT=${MUTANT_CXX_OPT:--O0}
BASE_RESULTS=${MUTANT_BASE_RESULTS:-}
BASE_WAIT=${MUTANT_BASE_WAIT:-0}
RECORD=0
KILLED_ONLY=0
while [ $# -gt 0 ]; do
  case "$1" in
    --record) RECORD=1 ;;
    --killed-only) KILLED_ONLY=1 ;;
    *) break ;;
  esac
  shift
done
ONLY="$*"

fail() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

for tool in verilator python3 timeout make g++; do
  command -v "$tool" > /dev/null || fail "missing tool: $tool"
done
[ -f "$TABLE" ] || fail "missing table: $TABLE"
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)

# The copies differ in one line, so most compiler inputs repeat between
# builds. ccache reuses them where it is installed.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# ----------------------------------------------------------------------------
# Builds and test commands, run inside a copy of rtl/ and dv/
# ----------------------------------------------------------------------------
# Every test of one kind runs on the same build.
test_kind() {
  case "$1" in
    unit:copy_sel | unit:reseq | unit:egress) echo "${1#unit:}" ;;
    top4:*) echo top4 ;;
    top4e:*) echo top4e ;;
    *) return 1 ;;
  esac
}

TOP4="TB_PORTS=4 TB_VJOBS=$CC_JOBS"
TOP4E="TB_PORTS=4e TB_VJOBS=$CC_JOBS"

build_command() {
  case "$1" in
    copy_sel) echo "make -f dv/unit/copy_sel/copy_sel.mk copy-sel-build" ;;
    reseq) echo "make -f dv/unit/output/output.mk output-tb" ;;
    egress) echo "make -f dv/unit/output/output.mk egress-tb" ;;
    top4) echo "make -f dv/tb/tb.mk $TOP4 tb-build" ;;
    top4e) echo "make -f dv/tb/tb.mk $TOP4E tb-build" ;;
  esac
}

run_command() {
  case "$1" in
    unit:copy_sel) echo "make -f dv/unit/copy_sel/copy_sel.mk copy-sel-check" ;;
    unit:reseq) echo "make -f dv/unit/output/output.mk output-reseq-test" ;;
    unit:egress) echo "make -f dv/unit/output/output.mk egress-test" ;;
    top4:*) echo "make -f dv/tb/tb.mk $TOP4 tb-run-${1#top4:}" ;;
    top4e:*) echo "make -f dv/tb/tb.mk $TOP4E tb-run-${1#top4e:}" ;;
  esac
}

# Names of the coverage runs of one test. The coverage runs leave the
# short-epoch build out, so its names are never found there and its baseline
# is always built.
cover_runs() {
  case "$1" in
    unit:copy_sel) echo "copy_sel_np16 copy_sel_np4" ;;
    unit:reseq) echo "output" ;;
    unit:egress) echo "egress" ;;
    top4:*) echo "top4_${1#top4:}" ;;
    top4e:*) echo "top4e_${1#top4e:}" ;;
  esac
}

# A run is a kill only when the testbench reports the failure itself: its
# failure verdict, a bound assertion or the cycle watchdog. A crash without
# a verdict and a wall-clock time-out are no kills.
verdict() {
  local log=$1 rc=$2
  if [ "$rc" -eq 124 ]; then
    echo "timeout"
  elif [ "$rc" -eq 0 ]; then
    echo "survived"
  elif grep -qE '^[0-9]+ passed, [1-9][0-9]* failed|^FAIL|\] FAIL after|Assertion failed' "$log"; then
    echo "killed"
  else
    echo "crash"
  fi
}

# One job: ID KIND TESTS... IDs starting with "base" build the unmutated
# design and run every test of their kind on it.
run_one() {
  local id=$1 kind=$2 dir=$OUT/$1
  shift 2
  rm -rf "$dir"
  mkdir -p "$dir/build/copy_sel" "$dir/build/output"
  cp -r rtl dv "$dir/"
  sed -i -E "s/--build -j [0-9]+/--build -j $CC_JOBS/" "$dir"/dv/tb/tb.mk "$dir"/dv/unit/*/*.mk

  # The top level and the resequencer spend most of their time in the C++
  # compiler and little in their test, so their copies compile unoptimized
  sed -i -E "s/^(TB_CFLAGS_BASE +:= -std=c\+\+17) -O2/\1 $CXX_OPT/" "$dir"/dv/tb/tb.mk
  sed -i -E "/^OUTPUT_VFLAGS/,/^ *--top-module/s/-std=c\+\+17 -O2/-std=c++17 $CXX_OPT/" "$dir"/dv/unit/output/output.mk

  # The coverage runs are the same tests on the same seeds, so where they all
  # passed the unmutated design need not be built again. The base jobs run
  # last and wait up to BASE_WAIT seconds for the coverage runs to finish.
  if [ "${id#base}" != "$id" ] && [ -n "$BASE_RESULTS" ]; then
    local waited=0
    while [ ! -f "$BASE_RESULTS" ] && [ "$waited" -lt "$BASE_WAIT" ]; do
      sleep 10
      waited=$((waited + 10))
    done
  fi
  if [ "${id#base}" != "$id" ] && [ -n "$BASE_RESULTS" ] && [ -f "$BASE_RESULTS" ]; then
    local test name all=""
    for test in "$@"; do
      for name in $(cover_runs "$test"); do
        grep -qx "PASS $name" "$BASE_RESULTS" || all="$all $test=not-in-coverage"
      done
    done
    if [ -z "$all" ]; then
      for test in "$@"; do all="$all $test=survived"; done
      echo "${all# }" > "$dir/result"
      echo "passed in $BASE_RESULTS" > "$dir/build.log"
      return
    fi
  fi
  if [ -z "$(build_command "$kind")" ]; then
    echo "unknown test" > "$dir/result"
    return
  fi
  if [ "${id#base}" = "$id" ]; then
    if ! python3 dv/mutants/draw.py apply "$TABLE" "$id" "$dir" > "$dir/apply.log" 2>&1; then
      echo "line gone" > "$dir/result"
      return
    fi
  fi
  if ! (cd "$dir" && timeout "$BUILD_TIMEOUT" $(build_command "$kind") > build.log 2>&1); then
    echo "no build" > "$dir/result"
    return
  fi
  local test result all=""
  for test in "$@"; do
    local log=$dir/run-${test//:/-}.log
    (cd "$dir" && timeout "$RUN_TIMEOUT" $(run_command "$test") > "$log" 2>&1)
    result=$(verdict "$log" $?)
    all="$all $test=$result"
  done
  if [ "${id#base}" = "$id" ]; then
    echo "$result" > "$dir/result"
  else
    echo "${all# }" > "$dir/result"
  fi
  rm -rf "$dir/build"
}
export -f run_one test_kind build_command run_command verdict cover_runs
export TABLE OUT CC_JOBS BUILD_TIMEOUT RUN_TIMEOUT BASE_RESULTS BASE_WAIT TOP4 TOP4E CXX_OPT

# ----------------------------------------------------------------------------
# Jobs: every mutant, then the unmutated design once per kind
# ----------------------------------------------------------------------------
rows=$(grep -v -e '^#' -e '^id	' "$TABLE" | awk -F'\t' 'NF >= 9')
if [ -n "$ONLY" ]; then
  rows=$(echo "$rows" | awk -F'\t' -v only=" $ONLY " 'index(only, " " $1 " ")')
fi
if [ "$KILLED_ONLY" = 1 ]; then
  echo "rows not recorded as killed, left out of this run:"
  echo "$rows" | awk -F'\t' '$9 != "killed" { printf "  %s %s:%s %s\n", $1, $2, $3, $9 }'
  rows=$(echo "$rows" | awk -F'\t' '$9 == "killed"')
fi
[ -n "$rows" ] || fail "no mutant rows in $TABLE"

# One line per job, ID KIND TESTS..., without a trailing blank, which xargs
# would take as a continuation
jobs_file=$OUT/jobs.txt
tests=$(echo "$rows" | cut -f8 | sort -u)
{
  echo "$rows" | while IFS=$'\t' read -r id _ _ _ _ _ _ test _; do
    echo "$id $(test_kind "$test" || echo unknown) $test"
  done
  for kind in $(for t in $tests; do test_kind "$t"; done | sort -u); do
    line="base-$kind $kind"
    for t in $tests; do
      [ "$(test_kind "$t")" = "$kind" ] && line="$line $t"
    done
    echo "$line"
  done
} > "$jobs_file"

start=$(date +%s)
echo "running $(wc -l < "$jobs_file") jobs, $JOBS at a time"
xargs -P "$JOBS" -L 1 bash -c 'run_one "$0" "$@"; echo "$0 $(cat '"$OUT"'/$0/result)"' < "$jobs_file"
echo "elapsed $(($(date +%s) - start)) s"

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
passed=0
failed=0
while read -r id kind tests; do
  [ "${id#base}" != "$id" ] || continue
  result=$(cat "$OUT/$id/result" 2> /dev/null || echo "not run")
  for item in $result; do
    if [ "${item##*=}" != "survived" ]; then
      echo "unmutated design fails: $item (see $OUT/$id)"
      failed=$((failed + 1))
    fi
  done
  [ -n "$result" ] || failed=$((failed + 1))
done < "$jobs_file"

results=$OUT/results.tsv
: > "$results"
while IFS=$'\t' read -r id file line unit class old new test previous; do
  result=$(cat "$OUT/$id/result" 2> /dev/null || echo "not run")
  if [ "$result" = "survived" ]; then
    case "$previous" in
      waived* | equivalent*) result=$previous ;;
    esac
  fi
  case "$result" in
    killed | waived* | equivalent*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%s\t%s\n' "$id" "$result" >> "$results"
  printf '%-4s %-28s %-22s %s\n' "$id" "$file:$line" "$test" "$result"
done <<< "$rows"

if [ "$RECORD" = 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $2; next }
    /^#/ || $1 == "id" || !($1 in result) { print; next }
    { $9 = result[$1]; print }' "$results" "$TABLE" > "$OUT/table.tmp" && mv "$OUT/table.tmp" "$TABLE"
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
