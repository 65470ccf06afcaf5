#!/usr/bin/env bash
# Testbench self-test runner
#
# run_selftest.sh verilator BINARY LOGDIR "SEEDS" ARGS...
# run_selftest.sh sim "COMMAND" LOGDIR "SEEDS" ARGS...
#
# Each seed runs the passing case, with a reset in mid-traffic on every second seed.
# Each deliberate break of a rule then runs once and must fail with its checker's message.

set -u

mode=$1
runner=$2
logdir=$3
seeds=$4
shift 4
common=("$@")

# Expected messages of each break, separated by ';;'
declare -A expect=(
  [wb_read]='jc_axi_mem: contract: .*read of line .* while its write-back waits for B'
  [wb_wb]='jc_axi_mem: contract: .*second write-back of line .* while an earlier one waits for B'
  [bi_early]='jc_bi_source: .*response for line .* while its write-back waits for B'
  [bi_unasked]='jc_bi_source: .*response for line .* without an open request;;jc_bi_checker: response for a line without an open request'
  [bi_read]='jc_bi_source: .*read of line .* issued while its back-invalidate is open'
  [aw_unstable]='jc_axi_checker: AW dropped or changed before AWREADY'
  [wlast]='jc_axi_mem: contract: .*WLAST on beat 3 of a 4-beat burst;;jc_axi_checker: WLAST not on the last beat of its burst'
  [w_early]="jc_axi_mem: contract: .*W beat before its write's AWVALID;;jc_axi_checker: W beat before its write's AWVALID"
  [apb_setup]='jc_apb_checker: setup phase not followed by its access phase'
  [early_ready]='jc_axi_checker: output not at its reset value in reset;;jc_bi_checker: output not at its reset value in reset'
)
breaks=(wb_read wb_wb bi_early bi_unasked bi_read aw_unstable wlast w_early apb_setup early_ready)

passed=0
failed=0
mkdir -p "$logdir"

run() {
  local log=$1
  local seed=$2
  shift 2
  if [ "$mode" = verilator ]; then
    "$runner" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 \
      +seed="$seed" "${common[@]}" "$@" > "$log" 2>&1
  else
    $runner --seed "$seed" +seed="$seed" "${common[@]}" "$@" > "$log" 2>&1
  fi
}

for seed in $seeds; do
  extra=()
  name="seed $seed"
  if [ $((seed % 2)) -eq 0 ]; then
    extra=(+reset_at=5003)
    name="seed $seed, reset in mid-traffic"
  fi
  log="$logdir/$mode-pass-$seed.log"
  run "$log" "$seed" "${extra[@]}"
  status=$?
  if [ $status -eq 0 ] && grep -q "^jc_tb_selftest: PASS seed $seed" "$log"; then
    echo "test-tb: $mode: $name passed"
    passed=$((passed + 1))
  else
    echo "test-tb: $mode: $name FAILED (exit $status, $log)"
    grep -E 'jc_tb_selftest:|Error|ERROR|FATAL|Fatal' "$log" | head -20
    failed=$((failed + 1))
  fi
done

seed=${seeds%% *}
for brk in "${breaks[@]}"; do
  log="$logdir/$mode-break-$brk.log"
  extra=(+break="$brk")
  [ "$brk" = early_ready ] && extra+=(+reset_at=5003 +break_at=4000)
  run "$log" "$seed" "${extra[@]}"
  status=$?
  missing=""
  IFS=$'\n' read -r -d '' -a patterns < <(printf '%s' "${expect[$brk]}" | sed 's/;;/\n/g'; printf '\0')
  for pattern in "${patterns[@]}"; do
    grep -qE -- "$pattern" "$log" || missing="$missing [$pattern]"
  done
  grep -q "^jc_selftest_master: broke\|^jc_tb_selftest: broke" "$log" || missing="$missing [break applied]"
  if [ $status -ne 0 ] && grep -q "jc_tb_selftest: FAIL" "$log" && [ -z "$missing" ]; then
    echo "test-tb: $mode: expected failure '$brk' failed as it must"
    passed=$((passed + 1))
  else
    echo "test-tb: $mode: expected failure '$brk' did not fail as it must (exit $status, missing$missing, $log)"
    failed=$((failed + 1))
  fi
done

echo "test-tb: $mode: $passed passed, $failed failed"
[ $failed -eq 0 ]
