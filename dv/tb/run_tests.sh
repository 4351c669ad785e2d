#!/usr/bin/env bash
# usage: run_tests.sh BINARY LOG_DIR "KNOWN_ISSUES" TEST:SEED...
set -u
binary=$1
logs=$2
known=" $3 "
shift 3

mkdir -p "${logs}"
passed=0
failed=0
known_failed=0
for run in "$@"; do
  test=${run%%:*}
  seed=${run##*:}
  log="${logs}/${test}.seed${seed}.log"
  if [ ! -x "${binary}" ]; then
    echo "FAIL ${run}: no test binary ${binary}"
    failed=$((failed + 1))
    continue
  fi
  "${binary}" --test "${test}" --seed "${seed}" +verilator+seed+"${seed}" +verilator+rand+reset+2 > "${log}" 2>&1
  status=$?
  if [ "${status}" -eq 0 ] && grep -q '^PASS$' "${log}" && ! grep -q -E '^(FAIL|%Error)' "${log}"; then
    echo "pass ${run}"
    passed=$((passed + 1))
  elif [[ "${known}" == *" ${test} "* ]]; then
    echo "known issue ${run}: $(grep -m1 -E '^(FAIL|%Error)' "${log}" || echo "exit ${status}")"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL ${run}: $(grep -m1 -E '^(FAIL|%Error)' "${log}" || echo "exit ${status}, no PASS line")"
    failed=$((failed + 1))
  fi
done

echo "known issues failing: ${known_failed}"
echo "${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
