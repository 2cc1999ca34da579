#!/usr/bin/env bash
# ============================================================================
# run.sh : run every mutant of the table against its test
# ============================================================================
# Usage: dv/mutants/run.sh [--record] [ID ...]
#   --record writes the results back into the table's result column.

set -u

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
TABLE=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
OUT=${MUTANT_BUILD:-build/mutants}
JOBS=${MUTANT_JOBS:-8}
CC_JOBS=${MUTANT_CC_JOBS:-2}
BUILD_TIMEOUT=${MUTANT_BUILD_TIMEOUT:-1500}
RUN_TIMEOUT=${MUTANT_RUN_TIMEOUT:-1800}
RECORD=0
if [ "${1:-}" = "--record" ]; then
  RECORD=1
  shift
fi
ONLY="$*"

fail() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

for tool in verilator python3 shuf timeout make g++; do
  command -v "$tool" > /dev/null || fail "missing tool: $tool"
done
[ -f "$TABLE" ] || fail "missing table: $TABLE"
mkdir -p "$OUT"

# ----------------------------------------------------------------------------
# Test commands, run inside a copy of rtl/ and dv/
# ----------------------------------------------------------------------------
test_commands() {
  case "$1" in
    unit:copy_sel)
      BUILD="make -f dv/unit/copy_sel/copy_sel.mk copy-sel-build"
      RUN="make -f dv/unit/copy_sel/copy_sel.mk copy-sel-check" ;;
    unit:reseq)
      BUILD="make -f dv/unit/output/output.mk output-tb"
      RUN="make -f dv/unit/output/output.mk output-reseq-test" ;;
    unit:egress)
      BUILD="make -f dv/unit/output/output.mk egress-tb"
      RUN="make -f dv/unit/output/output.mk egress-test" ;;
    top4:*)
      local vars="TB_PORTS=4 TB_RTL_F=rtl/jx_reduced.f TB_BUILD=build/tb"
      BUILD="make -f dv/tb/tb.mk $vars tb-build"
      RUN="make -f dv/tb/tb.mk $vars tb-run-${1#top4:}" ;;
    *)
      return 1 ;;
  esac
}

# One job: ID TEST. IDs starting with "base" run the unmutated design.
run_one() {
  local id=$1 test=$2 dir=$OUT/$1
  rm -rf "$dir"
  mkdir -p "$dir/build/copy_sel" "$dir/build/output"
  cp -r rtl dv "$dir/"

  # The copy builds with a few compiler jobs, because many copies build at once
  sed -i -E "s/--build -j [0-9]+/--build -j $CC_JOBS/" "$dir"/dv/tb/tb.mk "$dir"/dv/unit/*/*.mk

  if [ "${id#base}" = "$id" ]; then
    if ! python3 dv/mutants/draw.py apply "$TABLE" "$id" "$dir" > "$dir/apply.log" 2>&1; then
      echo "line gone" > "$dir/result"
      return
    fi
  fi
  if ! test_commands "$test"; then
    echo "unknown test" > "$dir/result"
    return
  fi
  if ! (cd "$dir" && timeout "$BUILD_TIMEOUT" $BUILD > build.log 2>&1); then
    echo "no build" > "$dir/result"
    return
  fi
  (cd "$dir" && timeout "$RUN_TIMEOUT" $RUN > run.log 2>&1)
  case $? in
    0) echo "survived" > "$dir/result" ;;
    124) echo "timeout" > "$dir/result" ;;
    *) echo "killed" > "$dir/result" ;;
  esac
}
export -f run_one test_commands
export TABLE OUT CC_JOBS BUILD_TIMEOUT RUN_TIMEOUT

# ----------------------------------------------------------------------------
# Jobs: the unmutated design once per test, then every mutant
# ----------------------------------------------------------------------------
rows=$(grep -v -e '^#' -e '^id	' "$TABLE" | awk -F'\t' 'NF >= 9')
if [ -n "$ONLY" ]; then
  rows=$(echo "$rows" | awk -F'\t' -v only=" $ONLY " 'index(only, " " $1 " ")')
fi
[ -n "$rows" ] || fail "no mutant rows in $TABLE"
jobs_file=$OUT/jobs.txt
{
  echo "$rows" | cut -f8 | sort -u | awk '{ name = $1; gsub(/[:]/, "-", name); print "base-" name, $1 }'
  echo "$rows" | awk -F'\t' '{ print $1, $8 }'
} > "$jobs_file"

start=$(date +%s)
echo "running $(wc -l < "$jobs_file") jobs, $JOBS at a time"
xargs -P "$JOBS" -L 1 bash -c 'run_one "$0" "$1"; echo "$0 $1 $(cat '"$OUT"'/$0/result)"' < "$jobs_file"
echo "elapsed $(($(date +%s) - start)) s"

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
passed=0
failed=0
while read -r id test; do
  [ "${id#base}" != "$id" ] || continue
  result=$(cat "$OUT/$id/result" 2> /dev/null || echo "not run")
  if [ "$result" != "survived" ]; then
    echo "unmutated design fails $test: $result (see $OUT/$id)"
    failed=$((failed + 1))
  fi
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
  printf '%-4s %-28s %-18s %s\n' "$id" "$file:$line" "$test" "$result"
done <<< "$rows"

if [ "$RECORD" = 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $2; next }
    /^#/ || $1 == "id" || !($1 in result) { print; next }
    { $9 = result[$1]; print }' "$results" "$TABLE" > "$OUT/table.tmp" && mv "$OUT/table.tmp" "$TABLE"
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
