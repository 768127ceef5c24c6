#!/bin/sh
# Usage: run_suite.sh BINARY LOG_DIR "test:seed ..." [KNOWN_ISSUES_FILE] [PLUSARGS] [figures]
set -u
binary=$1
logs=$2
runs=$3
known=${4:-/dev/null}
plusargs=${5:-}
figures=${6:-}
jobs=${TOP_JOBS:-$(nproc)}
# Coverage counts of each run go to files named from COVERAGE_PREFIX when it is set
coverage=${COVERAGE_PREFIX:-}

mkdir -p "$logs"
[ -z "$coverage" ] || mkdir -p "$(dirname "$coverage")"
rm -f "$logs"/*.log "$logs"/*.status "$logs"/results

if [ ! -x "$binary" ]; then
  echo "FAIL suite: $binary was not built"
  echo "0 passed, 1 failed"
  exit 1
fi

# RUNS
for run in $runs; do echo "$run"; done | xargs -P "$jobs" -I{} sh -c '
  run={}
  name=${run%%:*}
  seed=${run#*:}
  timeout 900 "$2" +test=$name +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 $3 \
    ${4:+"+verilator+coverage+file+$4$name.$seed.dat"} >"$1/$name.$seed.log" 2>&1
  echo $? >"$1/$name.$seed.status"
' sh "$logs" "$binary" "$plusargs" "$coverage"

# VERDICTS
# A known issue names the runs it may explain and the error it starts with. The
# first error of the run decides, because later errors can follow from it.
issues=$(grep -v -e "^#" -e "^$" "$known" | cut -f1)
field() { grep -v "^#" "$known" | awk -F "\t" -v id="$1" -v column="$2" '$1 == id { print $column }'; }

for status_file in "$logs"/*.status; do
  base=${status_file%.status}
  log=$base.log
  label=$(basename "$base")
  name=${label%%.*}
  status=$(cat "$status_file")
  grep -E "timeout after" "$log"
  if [ "$status" -eq 0 ] && grep -q "^PASS $name " "$log"; then
    echo "PASS $label" | tee -a "$logs/results"
    continue
  fi
  if [ "$status" -eq 124 ]; then
    echo "FAIL $label (wall-clock time-out)" | tee -a "$logs/results"
    continue
  fi
  first=$(grep -E "^ERROR|Assertion failed|%Error" "$log" | head -1)
  if [ -z "$first" ]; then
    echo "FAIL $label (exit $status, no verdict and no error line)" | tee -a "$logs/results"
    continue
  fi
  match=""
  for id in $issues; do
    if printf "%s\n" "$label" | grep -q -x -E "$(field "$id" 2)" &&
      printf "%s\n" "$first" | grep -q -E "$(field "$id" 3)"; then
      match=$id
      break
    fi
  done
  if [ -n "$match" ]; then
    echo "KNOWN $label $match" >>"$logs/results"
    echo "FAIL $label (known issue $match): $(printf "%s" "$first" | cut -c1-140)"
  else
    echo "FAIL $label: $(printf "%s" "$first" | cut -c1-160)" | tee -a "$logs/results"
  fi
done

# SUMMARY
# Target figures as the perf tests print them, or "not measured" when a run
# ended before its figure.
figure() {
  [ -f "$logs/$1.1.log" ] || return 0
  value=$(grep -h -E "$2" "$logs/$1.1.log" 2>/dev/null | head -1 | awk -v field="$3" '{ print $field }')
  echo "target $4: ${value:-not measured}${value:+${5:+ $5}} (limit $6, $1)"
}
if [ -n "$figures" ]; then
  figure perf_snoop_miss "^alone snoop_miss_latency_max" 3 "directory-miss snoop latency, alone" cycles 8
  figure perf_snoop_miss_mixed "^mixed snoop_miss_latency_max" 3 "directory-miss snoop latency, mixed" cycles 8
  figure perf_read_bw "^read_bandwidth" 2 "coherent read share of RXDAT cycles" "" 0.90
  figure ue_recovery_target "^ue_recovery" 2 "uncorrectable error, DIR_UE to UE_DONE" cycles 300
  figure perf_atomic_rate "^atomic_rate " 2 "SRSP_ATOMIC per cycle, eight slices to one address" "" 0.5
  figure perf_atomic_rate_fadd32 "^atomic_rate_fadd32 " 2 "SRSP_ATOMIC per cycle, binary32 add" "" 0.5
  figure perf_atomic_rate_fadd64 "^atomic_rate_fadd64 " 2 "SRSP_ATOMIC per cycle, binary64 add" "" 0.5
  figure perf_atomic_rate_fmin "^atomic_rate_fmin " 2 "SRSP_ATOMIC per cycle, binary64 minimum" "" 0.5
  figure perf_atomic_rate_fmax "^atomic_rate_fmax " 2 "SRSP_ATOMIC per cycle, binary32 maximum" "" 0.5
fi

passed=$(grep -c "^PASS" "$logs/results")
known_count=$(grep -c "^KNOWN" "$logs/results")
new_count=$(grep -c "^FAIL" "$logs/results")
known_list=$(grep "^KNOWN" "$logs/results" | awk '{ print $3 " " $2 }' | sort | paste -s -d, - | sed 's/,/, /g')
echo "logs in $logs"
echo "new failures: $new_count"
echo "known failures: $known_count${known_list:+ ($known_list)}"
echo "$passed passed, $((known_count + new_count)) failed"
[ "$new_count" -eq 0 ]
