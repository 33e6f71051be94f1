#!/usr/bin/env bash
# ============================================================================
# run_top_nat.sh
# Runs stk_nat top-level test:seed pairs and sums up
# ============================================================================

set -u
build=$1
shift
jobs=${TOP_NAT_JOBS:-2}
failed=()
known=()
passed=0

# Runs named in TOP_NAT_KNOWN_FAIL are known issues. They still run and
# report, but their failure does not fail the target.
known_fail=" ${TOP_NAT_KNOWN_FAIL:-} "

# ---- One run ---------------------------------------------------------------

run_one() {
  local run=$1
  local test=${run%%:*}
  local seed=${run##*:}
  local log=$build/$test.$seed.log
  local args=(+test=$test +seed=$seed +verilator+seed+$seed)
  case $test in
    random_init) args=(+test=random +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 +txns=500) ;;
    fair_share_short) args=(+test=fair_share +window=20000 +seed=$seed +verilator+seed+$seed) ;;
    fair_share_read) args=(+test=fair_share +write_percent=0 +seed=$seed +verilator+seed+$seed) ;;
    fair_share_read_short) args=(+test=fair_share +write_percent=0 +window=20000 +seed=$seed +verilator+seed+$seed) ;;
  esac
  local start=$SECONDS
  timeout 1800 "$build/Vstk_nat_tb_top" "${args[@]}" > "$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "^PASS:" "$log"; then
    echo "PASS $status $((SECONDS - start))" > "$log.result"
  else
    echo "FAIL $status $((SECONDS - start))" > "$log.result"
  fi
}

for run in "$@"; do
  rm -f "$build/${run%%:*}.${run##*:}.log.result"
done

for run in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$run" &
done
wait

# ---- Summary ---------------------------------------------------------------

for run in "$@"; do
  test=${run%%:*}
  seed=${run##*:}
  log=$build/$test.$seed.log
  read -r verdict status took < "$log.result" || { verdict=FAIL; status=none; took=0; }
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS: top_nat $test seed $seed ($took s)"
    case $known_fail in *" $run "*) echo "NOTE: $run is listed as a known failure but passed" ;; esac
  else
    case $known_fail in
      *" $run "*)
        known+=("$run")
        echo "XFAIL: top_nat $test seed $seed, known issue (exit $status, see $log)" ;;
      *)
        failed+=("$run")
        echo "FAIL: top_nat $test seed $seed (exit $status, see $log)" ;;
    esac
    grep -m 5 -E "^(ERROR|FAIL)|%Error|%Fatal|Assertion" "$log" | sed 's/^/      /'
  fi
done

if [ ${#known[@]} -ne 0 ]; then
  echo "XFAIL: ${#known[@]} known failures: ${known[*]}"
fi

if [ ${#failed[@]} -ne 0 ]; then
  echo "FAIL: test-top-nat, ${#failed[@]} of $# runs failed: ${failed[*]}"
  exit 1
fi
echo "PASS: test-top-nat, $passed runs"
