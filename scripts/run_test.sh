#!/usr/bin/env bash
set -uo pipefail

if (( $# < 3 )); then
  echo "usage: run_test.sh LOG_DIR NAME COMMAND [ARG...]" >&2
  exit 2
fi

log_dir=$1
name=$2
shift 2
known_issues=${KNOWN_ISSUES:-dv/known_issues.txt}
time_limit=${TEST_TIMEOUT:-3600}

mkdir -p "$log_dir"
log=$log_dir/$name.log

# KNOWN FAILURES
listed=0
reason=
if [[ -f $known_issues ]]; then
  while IFS= read -r line || [[ -n $line ]]; do
    [[ -z $line || $line == \#* ]] && continue
    if [[ ! $line =~ ^([A-Za-z0-9_.+-]+)$'\t'(.+)$ ]]; then
      echo "FAIL: $name ($known_issues has a line that is not 'name<TAB>reason': $line)"
      exit 1
    fi
    if [[ ${BASH_REMATCH[1]} == "$name" ]]; then
      listed=1
      reason=${BASH_REMATCH[2]}
    fi
  done < "$known_issues"
fi

# RUN
# The wall-clock and CPU seconds of the run go to NAME.time beside its log, for scripts/ci_times.py.
/usr/bin/time -f '%e %U %S' -o "$log_dir/$name.time" \
  timeout --kill-after=30 "$time_limit" "$@" > "$log" 2>&1 < /dev/null
status=$?

# The log tail is indented so that its own PASS and FAIL lines are not counted twice.
show_log() {
  echo "  last lines of $log:"
  tail -n 40 "$log" | sed 's/^/  | /'
}

if [[ $status -eq 0 && $listed -eq 0 ]]; then
  echo "PASS: $name"
elif [[ $status -eq 0 ]]; then
  echo "FAIL: $name passes but is listed in $known_issues; remove its line"
  exit 1
elif [[ $listed -eq 1 ]]; then
  echo "KNOWN-FAIL: $name ($reason)"
elif [[ $status -eq 124 || $status -eq 137 ]]; then
  echo "FAIL: $name (no result within $time_limit s)"
  show_log
  exit 1
else
  echo "FAIL: $name (exit status $status)"
  show_log
  exit 1
fi
