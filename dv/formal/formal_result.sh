#!/usr/bin/env bash
set -uo pipefail

if (( $# != 2 )); then
  echo "usage: formal_result.sh NAME SBY_DIR" >&2
  exit 2
fi

name=$1
dir=$2
log=$dir/logfile.txt
config=$dir/config.sby

if [[ ! -f $log || ! -f $config ]]; then
  echo "$name: no result ($log or $config missing)"
  exit 1
fi

mode=$(sed -n 's/^mode[[:space:]]\+\([a-z]\+\).*/\1/p' "$config" | head -n 1)
depth=$(sed -n 's/^depth[[:space:]]\+\([0-9]\+\).*/\1/p' "$config" | head -n 1)
seconds=$(sed -n 's/.*summary: Elapsed clock time .*(\([0-9]\+\))$/\1/p' "$log" | tail -n 1)
status=$(sed -n 's/.*DONE (\([A-Z]\+\), rc=[0-9]\+)$/\1/p' "$log" | tail -n 1)

if [[ -z $mode || -z $depth || -z $seconds || -z $status ]]; then
  echo "$name: no result (unreadable $log)"
  exit 1
fi

# A pass counts as unbounded only when sby reports the induction, never from the mode alone
if [[ $status == PASS && $mode == prove ]] && grep -q 'summary: successful proof by k-induction' "$log"; then
  echo "$name: proved, unbounded (k-induction, depth $depth), $seconds s"
elif [[ $status == PASS && $mode == bmc ]]; then
  echo "$name: passed, bounded (depth $depth), $seconds s"
elif [[ $status == PASS ]]; then
  echo "$name: no result (mode $mode passed without a k-induction proof)"
  exit 1
else
  # run_test.sh has already failed the run, or listed it as a known failure
  echo "$name: $status after $seconds s (mode $mode, depth $depth)"
fi
