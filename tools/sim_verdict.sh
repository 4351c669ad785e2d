#!/usr/bin/env bash
set -u
status=$1
base=$2

fail() {
  echo "FAIL ${base}: $1" >&2
  tail -n 20 "${base}.log" >&2
  exit 1
}

[ "${status}" -eq 0 ] || fail "exit code ${status}"
[ -s "${base}.status" ] || fail "no status file"

read -r first_word first_count < <(sed -n 1p "${base}.status")
read -r end_word _ < <(sed -n 2p "${base}.status")
[ "${first_word:-}" = "ran" ] || fail "status line 1 unreadable"
[ "${first_count:-x}" = "0" ] || fail "status reports ${first_count} errors"
[ "${end_word:-}" = "finish" ] || fail "run ended by '${end_word:-nothing}'"

if grep -q -E '^(ERROR|FATAL)' "${base}.log"; then
  fail "errors in the log"
fi
grep -q '^PASS$' "${base}.log" || fail "no PASS line"
echo "pass ${base}"
