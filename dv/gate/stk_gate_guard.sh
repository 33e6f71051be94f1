#!/bin/bash
# ============================================================================
# stk_gate_guard.sh
# Runs a build, stopping it when memory runs short
# ============================================================================

# Usage: stk_gate_guard.sh MIN_AVAIL_GB LOG COMMAND...

set -u
min_avail_mb=$(($1 * 1024))
log=$2
shift 2

# Run the command in a session of its own, so that the compilers and makes
# it starts are stopped with it and counted in its peak.
setsid "$@" > "$log" 2>&1 &
build=$!
peak_mb=0
stopped_mb=0
start=$(date +%s)

while kill -0 "$build" 2>/dev/null; do
  used_mb=$( { ps -o rss= -s "$build" || true; } | awk '{n += $1} END {print int(n / 1024)}')
  if test "$used_mb" -gt "$peak_mb"; then
    peak_mb=$used_mb
  fi
  avail_mb=$(free -m | awk '/^Mem:/ {print $7}')
  if test "$avail_mb" -lt "$min_avail_mb" -a "$stopped_mb" = 0; then
    kill -- -"$build"
    stopped_mb=$avail_mb
  fi
  sleep 5
done

status=0
wait "$build" || status=$?
echo "gate-top: $(basename "$log" .log) peak $peak_mb MB, took $((($(date +%s) - start + 30) / 60)) min"
if test "$stopped_mb" != 0; then
  echo "FAIL: gate-top: $(basename "$log" .log) stopped with $stopped_mb MB available (see $log)"
  exit 1
fi
if test "$status" != 0; then
  tail -20 "$log"
  echo "FAIL: gate-top: $(basename "$log" .log) exited with $status (see $log)"
  exit 1
fi
