#!/bin/bash
# ============================================================================
# stk_gate_guard.sh
# Runs a build, stopping it when memory runs short
# ============================================================================

# stk_gate_guard.sh MIN_AVAIL_GB LOG COMMAND...
# The command runs in its own session, so that it and every process it
# starts can be stopped together. It is stopped when the machine's available
# memory falls below MIN_AVAIL_GB, before the kernel has to stop a process
# of its own choosing. The peak is the largest sum of the session's resident
# memory, sampled every five seconds.

set -u
min_avail_mb=$(($1 * 1024))
log=$2
shift 2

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
