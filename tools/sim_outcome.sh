#!/usr/bin/env bash
# usage: tools/sim_outcome.sh WORKDIR SEED TOP [ARGS]... (the arguments of tools/sim.sh)
set -uo pipefail

work=$1
outcome=$work/outcome
status=$work/poppy.status
output=$work/poppy.out

mkdir -p "$work"
rm -f "$outcome" "$status" "$output"

# Poppy compiles and runs in one command and exits 1 both when it refuses the
# sources and when the run fails, so its status file tells them apart. The
# outcome is no-build for refused sources and ran once the testbench has
# started and ended by itself ($finish, $fatal, $stop or no more events), with
# the first message of either on a second line. A run stopped from outside,
# or any other status, leaves no outcome.
bash "$(dirname "$0")/sim.sh" "$1" "$2" "$3" --status "$status" --status-ended "${@:4}" 2>&1 |
  tee "$output"
exit_status=${PIPESTATUS[0]}

case $(head -n 2 "$status" 2> /dev/null | cut -d' ' -f1 | tr '\n' ' ') in
  "refused refused ")
    echo no-build > "$outcome"
    grep -m1 -E ': error: ' "$output" | cut -c1-160 >> "$outcome"
    ;;
  "ran finish " | "ran fatal " | "ran stop " | "ran idle ")
    echo ran > "$outcome"
    grep -m1 -E '^(ERROR|FATAL): ' "$output" | cut -c1-160 >> "$outcome"
    ;;
esac
exit "$exit_status"
