#!/usr/bin/env bash
# usage: run_tests.sh JOBS TARGET...
# runs make TARGET for each target in parallel and prints one closing count
set -u
jobs=$1
shift
logs=build/logs
mkdir -p "$logs"
known=dv/known_issues.txt
start=$SECONDS

if [ $# -eq 0 ]; then
  echo "test: no test targets defined"
  exit 1
fi

# COVERAGE=1 runs each target on the coverage builds and keeps their data for make coverage
run="make --no-print-directory "
if [ "${COVERAGE:-}" = 1 ]; then
  rm -rf build/coverage/data build/coverage/status build/coverage/logs
  mkdir -p build/coverage/logs
  run="make --no-print-directory -f Makefile -f mk/coverage.mk cov-test-"
fi

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c \
  "$run"'{} > '"$logs"'/{}.log 2>&1; echo $? > '"$logs"'/{}.rc'

# a listed line gives the failure its log must show in brackets after the target
seen() {
  local text
  text=$(sed -nE "s/^$1 \[([^]]+)\].*/\1/p" "$known")
  echo "${text:-no failure given in $known}"
}

pass=0
fail=0
known_fail=0
for target in "$@"; do
  rc=$(cat "$logs/$target.rc" 2>/dev/null || echo 99)
  listed=0
  if [ -f "$known" ] && grep -qE "^$target( |$)" "$known"; then
    listed=1
  fi
  if [ "$rc" = 0 ]; then
    pass=$((pass + 1))
    echo "PASS  $target"
    [ $listed = 1 ] && echo "      $target is listed as a known issue but passed; remove it from $known"
  elif [ $listed = 1 ] && ! grep -qF -- "$(seen "$target")" "$logs/$target.log"; then
    fail=$((fail + 1))
    echo "FAIL  $target (listed in $known, but its log lacks the failure given there; log $logs/$target.log)"
  elif [ $listed = 1 ]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN $target (fails as listed in $known; log $logs/$target.log)"
  else
    fail=$((fail + 1))
    echo "FAIL  $target (log $logs/$target.log)"
    tail -n 20 "$logs/$target.log" | sed 's/^/      /'
  fi
done

# A missing figure fails its own test, so an incomplete summary is reported
# here, and a summary that cannot run at all fails make test.
if [ ! -x scripts/targets.sh ]; then
  echo "test: scripts/targets.sh is missing, so the four targets are not reported"
  fail=$((fail + 1))
elif ! scripts/targets.sh; then
  echo "test: the target summary is incomplete, see the lines marked FAILED above"
fi

echo "known issues failing as listed: $known_fail"
echo "test: $pass passed, $fail failed, run time $((SECONDS - start)) s"
[ "$fail" -eq 0 ]
