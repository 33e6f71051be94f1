#!/usr/bin/env bash
# ============================================================================
# run_top.sh
# Runs top-level test:seed pairs and sums up
# ============================================================================

# The stk_nat testbench uses this script too, with TOP_BENCH=stk_nat_tb_top,
# TOP_LABEL=top_nat and its own TOP_INIT_TXNS and TOP_TIMEOUT. With
# TOP_COVERAGE=1 every run writes its coverage data to TEST.SEED.dat.
# The runs named in TOP_FIRST start ahead of the others, and the summary
# keeps the order given.
set -u
build=$1
shift
jobs=${TOP_JOBS:-4}
bench=${TOP_BENCH:-stk_tb_top}
label=${TOP_LABEL:-top}
init_txns=${TOP_INIT_TXNS:-150}
limit=${TOP_TIMEOUT:-1200}
failed=()
known=()
passed=0

# Runs named in TOP_KNOWN_FAIL are known issues (doc/known_issues.rst). They
# still run and report, but their failure does not fail the target.
known_fail=" ${TOP_KNOWN_FAIL:-} "

# ---- One run ---------------------------------------------------------------
# Writes its verdict line to the run's .result file, so the runs can go in
# parallel and be summed up in the order given.

run_one() {
  local run=$1
  local test=${run%%:*}
  local seed=${run##*:}
  local log=$build/$test.$seed.log
  local args=(+test=$test +seed=$seed +verilator+seed+$seed)
  local binary=$build/V$bench
  case $test in
    selftest) binary=$build/Vstk_tb_selftest; args=(+seed=$seed) ;;
    random_init) args=(+test=random +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 +txns=$init_txns) ;;
    fair_share_short) args=(+test=fair_share +window=20000 +seed=$seed +verilator+seed+$seed) ;;
    fair_share_read) args=(+test=fair_share +write_percent=0 +seed=$seed +verilator+seed+$seed) ;;
    fair_share_read_short) args=(+test=fair_share +write_percent=0 +window=20000 +seed=$seed +verilator+seed+$seed) ;;
    r6_refresh_limit_per_bank) args=(+test=r6_refresh_limit +per_bank +periods=8 +seed=$seed +verilator+seed+$seed) ;;
    r3_conflict_all_bank) args=(+test=r3_conflict +all_bank +seed=$seed +verilator+seed+$seed) ;;
    r6_refresh_limit_long) args=(+test=r6_refresh_limit +periods=8 +seed=$seed +verilator+seed+$seed) ;;
  esac
  if [ "${TOP_COUNTER_CHECK:-1}" = 0 ] && [ "$test" != selftest ]; then
    args+=(+no_counter_check)
  fi
  if [ "${TOP_COVERAGE:-0}" = 1 ] && [ "$test" != selftest ]; then
    rm -f "$build/$test.$seed.dat"
    args+=(+verilator+coverage+file+$build/$test.$seed.dat)
  fi
  local start=$SECONDS
  timeout "$limit" "$binary" "${args[@]}" > "$log" 2>&1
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

# ---- Start order -------------------------------------------------------------

first=" ${TOP_FIRST:-} "
given=" $* "
order=()
for run in ${TOP_FIRST:-}; do
  case $given in *" $run "*) order+=("$run") ;; esac
done
for run in "$@"; do
  case $first in *" $run "*) ;; *) order+=("$run") ;; esac
done

for run in "${order[@]}"; do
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
    echo "PASS: $label $test seed $seed ($took s)"
    case $known_fail in *" $run "*) echo "NOTE: $run is listed as a known failure but passed" ;; esac
  else
    case $known_fail in
      *" $run "*)
        known+=("$run")
        echo "XFAIL: $label $test seed $seed, known issue (exit $status, see $log)" ;;
      *)
        failed+=("$run")
        echo "FAIL: $label $test seed $seed (exit $status, see $log)" ;;
    esac
    grep -m 5 -E "^(ERROR|FAIL)|%Error|%Fatal|Assertion" "$log" | sed 's/^/      /'
  fi
done

if [ ${#known[@]} -ne 0 ]; then
  echo "XFAIL: ${#known[@]} known failures: ${known[*]}"
fi

if [ ${#failed[@]} -ne 0 ]; then
  echo "FAIL: test-${label//_/-}, ${#failed[@]} of $# runs failed: ${failed[*]}"
  exit 1
fi
echo "PASS: test-${label//_/-}, $passed runs"
