#!/usr/bin/env bash
# usage: run_formal.sh JOBS BUILD_DIR PROOF...
# a proof is name:file.sby[:task]; each prints one line, then one closing count
set -u
jobs=$1
build=$2
shift 2
here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "$build" && cd "$build" && pwd)
limit=${FORMAL_TIMEOUT:-540}
start=$SECONDS

if [ $# -eq 0 ]; then
  echo "formal: no proofs defined"
  exit 1
fi

run_one() {
  IFS=: read -r name file task <<< "$1"
  rm -f "$build/$name.rc"
  (cd "$here" && TMPDIR=/tmp timeout "$limit" sby -f -d "$build/$name" "$file" $task \
    > "$build/$name.log" 2>&1)
  echo $? > "$build/$name.rc"
}
export -f run_one
export here build limit

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

pass=0
fail=0
for proof in "$@"; do
  IFS=: read -r name file task <<< "$proof"
  status=$(cut -d' ' -f1 "$build/$name/status" 2>/dev/null)
  mode=$(awk '/^\[options\]/{o=1;next} /^\[/{o=0} o&&$1=="mode"{print $2}' "$here/$file")
  depth=$(awk '/^\[options\]/{o=1;next} /^\[/{o=0} o&&$1=="depth"{print $2}' "$here/$file")
  # a cut point that matches nothing leaves the logic in place, and the proof says less than it claims
  unmatched=$(grep -h "did not match any" "$build/$name/model/design.log" 2>/dev/null | head -n 1)
  seconds=$(sed -n 's/.*summary: Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* (\([0-9]*\)).*/\1/p' \
    "$build/$name.log" 2>/dev/null | tail -n 1)
  if [ -z "$unmatched" ] && [ "$(cat "$build/$name.rc" 2>/dev/null)" = 0 ] && [ "$status" = PASS ]; then
    pass=$((pass + 1))
    if [ "$mode" = prove ]; then
      echo "formal $name: PASS (prove, ${seconds:-?} s)"
    else
      echo "formal $name: PASS (bmc depth ${depth:-20}, ${seconds:-?} s)"
    fi
  else
    fail=$((fail + 1))
    echo "formal $name: FAIL"
    [ -n "$unmatched" ] && echo "      $unmatched"
    grep -hE "Assert failed|summary: +failed|ERROR|error:|DONE" "$build/$name.log" 2>/dev/null |
      head -n 8 | sed 's/^/      /'
    echo "      log $build/$name.log"
  fi
done

echo "formal: $pass passed, $fail failed, run time $((SECONDS - start)) s"
[ $fail -eq 0 ]
