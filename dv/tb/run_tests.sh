#!/usr/bin/env bash
# usage: run_tests.sh BINARY LOG_DIR "KNOWN_ISSUES" TEST:SEED...
# A known issue is TEST:SEED for one run, or TEST for every seed of it.
# Runs go side by side, TEST_JOBS at a time. The default is half the cores,
# because the two simulators' suites run at the same time under make -j.
# Under a make -j that offers its job slots by a named pipe (GNU make 4.4),
# every run also takes one of those slots, so that the runs share the cores
# with the other targets of that make.
# With COVERAGE_DIR set, a coverage build writes each run's data there as
# TEST.seedN.dat, known issues included.
# Each run leaves its log, its verdict, its wall seconds and its CPU seconds
# (user and system) in LOG_DIR as TEST.seedN.log, .verdict, .seconds and .cpu.
set -u
binary=$1
logs=$2
known=" $3 "
shift 3
jobs=${TEST_JOBS:-$(( $(nproc) > 1 ? $(nproc) / 2 : 1 ))}

mkdir -p "${logs}" ${COVERAGE_DIR:+"${COVERAGE_DIR}"}

# JOB SLOTS
# The slot that make gave this script is put back into the pool at the start,
# so that every run takes a slot of its own, and it is taken again at the end.
slots=
if [[ " ${MAKEFLAGS:-} " =~ \ --jobserver-auth=fifo:([^ ]+)\  ]] && [ -p "${BASH_REMATCH[1]}" ]; then
  exec {slots}<>"${BASH_REMATCH[1]}"
  printf '+' >&"${slots}"
fi

# ONE RUN
# Writes the verdict line to LOG_DIR/TEST.seedN.verdict.
run_one() {
  local run=$1
  local test=${run%%:*}
  local seed=${run##*:}
  local log="${logs}/${test}.seed${seed}.log"
  local verdict="${logs}/${test}.seed${seed}.verdict"
  if [ ! -x "${binary}" ]; then
    echo "FAIL ${run}: no test binary ${binary}" > "${verdict}"
    return
  fi
  local start=${SECONDS}
  local coverage=()
  if [ -n "${COVERAGE_DIR:-}" ]; then
    rm -f "${COVERAGE_DIR}/${test}.seed${seed}.dat"
    coverage=(+verilator+coverage+file+"${COVERAGE_DIR}/${test}.seed${seed}.dat")
  fi
  local status
  local TIMEFORMAT='%U %S'
  { time "${binary}" --test "${test}" --seed "${seed}" +verilator+seed+"${seed}" +verilator+rand+reset+2 "${coverage[@]}" \
      > "${log}" 2>&1; status=$?; } 2> "${logs}/${test}.seed${seed}.cpu"
  echo $(( SECONDS - start )) > "${logs}/${test}.seed${seed}.seconds"
  local listed=0
  if [[ "${known}" == *" ${test} "* || "${known}" == *" ${run} "* ]]; then
    listed=1
  fi
  if [ "${status}" -eq 0 ] && grep -q '^PASS$' "${log}" && ! grep -q -E '^(FAIL|%Error)' "${log}"; then
    if [ "${listed}" -eq 1 ]; then
      echo "pass ${run} (listed as a known issue)" > "${verdict}"
    else
      echo "pass ${run}" > "${verdict}"
    fi
  elif [ "${listed}" -eq 1 ]; then
    echo "known issue ${run}: $(grep -m1 -E '^(FAIL|%Error)' "${log}" || echo "exit ${status}")" > "${verdict}"
  else
    echo "FAIL ${run}: $(grep -m1 -E '^(FAIL|%Error)' "${log}" || echo "exit ${status}, no PASS line")" > "${verdict}"
  fi
}

# RUNS
for run in "$@"; do
  test=${run%%:*}
  seed=${run##*:}
  rm -f "${logs}/${test}.seed${seed}.verdict"
done
for run in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "${jobs}" ]; do
    wait -n
  done
  if [ -n "${slots}" ]; then
    read -r -N 1 -u "${slots}" token
    { run_one "${run}"; printf '%s' "${token}" >&"${slots}"; } &
  else
    run_one "${run}" &
  fi
done
wait
if [ -n "${slots}" ]; then
  read -r -N 1 -u "${slots}" token
  exec {slots}>&-
fi

# VERDICTS
# A run that left no verdict counts as failed.
passed=0
failed=0
known_failed=0
for run in "$@"; do
  test=${run%%:*}
  seed=${run##*:}
  verdict="${logs}/${test}.seed${seed}.verdict"
  if [ ! -f "${verdict}" ]; then
    echo "FAIL ${run}: no verdict"
    failed=$((failed + 1))
    continue
  fi
  line=$(cat "${verdict}")
  echo "${line}"
  case "${line}" in
    pass*) passed=$((passed + 1)) ;;
    known*) known_failed=$((known_failed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "known issues failing: ${known_failed}"
echo "${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
