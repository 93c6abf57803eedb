#!/usr/bin/env bash
set -uo pipefail

sim=$1
seed=$2
log=$3
"$sim" +seed="$seed" +log="$log" +verilator+seed+"$seed" || exit 1
python3 "$(dirname "$0")/loopchk.py" --variants "$log"
