#!/usr/bin/env bash
# ============================================================================
# run_proofs.sh : run the proof tasks and count results
# ============================================================================
# Usage: run_proofs.sh [id ...]   (default: every line of dv/formal/proofs)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root/dv/formal"
build=${BUILD:-build}
case "$build" in /*) ;; *) build=$root/$build ;; esac
out=$build/formal
mkdir -p "$out"

passed=0; failed=0; failed_list=()
while read -r id file task expect; do
    case "$id" in ''|\#*) continue ;; esac
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
        continue
    fi
    dir=$out/$id
    log=$out/$id.log
    start=$(date +%s)
    timeout "${FORMAL_TIMEOUT:-330}" sby -f -d "$dir" "$file" "$task" > "$log" 2>&1 < /dev/null
    rc=$?
    [ $rc -eq 124 ] && echo "SBY time-out after ${FORMAL_TIMEOUT:-330} s" >> "$log"
    seconds=$(( $(date +%s) - start ))
    status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -1)
    [ $rc -eq 124 ] && status=TIMEOUT
    if [ $rc -eq 0 ] && [ "$status" = PASS ]; then
        echo "PASS $id ($file $task, ${seconds} s)"
        passed=$((passed + 1))
    else
        trace=$(sed -n 's/.*counterexample trace: \(.*\)/\1/p' "$log" | head -1)
        echo "FAIL $id ($file $task, ${status:-no result}, exit $rc, ${seconds} s${trace:+, trace $trace}; see $log)"
        [ "${expect:-}" = known ] && echo "     $id is a listed failure of the design"
        failed=$((failed + 1)); failed_list+=("$id")
    fi
done < proofs

echo "formal: $passed passed, $failed failed${failed_list[*]:+ (${failed_list[*]})}"
[ $((passed + failed)) -gt 0 ] || { echo "formal: no proof ran"; exit 1; }
[ $failed -eq 0 ]
