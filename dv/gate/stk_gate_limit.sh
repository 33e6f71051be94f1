#!/bin/sh
# ============================================================================
# stk_gate_limit.sh
# Runs one gate step under a memory limit
# ============================================================================

# stk_gate_limit.sh <limit in kB> <time log> <command> [arguments]
# The wall time and peak resident memory of the step are appended to the log.

limit=$1
log=$2
shift 2
ulimit -v "$limit" || exit 1
exec /usr/bin/time -a -o "$log" -f "$(basename "$1") took %e s at %M kB" "$@"
