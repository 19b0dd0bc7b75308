#!/usr/bin/env bash
# ============================================================================
# run_proofs.sh : run the proof tasks, two at a time, and count results
# ============================================================================
# Usage: run_proofs.sh [id ...]   (default: every line of the proof list)
# FORMAL_JOBS sets how many proofs run at once (2), FORMAL_TIMEOUT overrides
# every proof's own time limit and FORMAL_LIST names the proof list (proofs).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root/dv/formal"
build=${BUILD:-build}
case "$build" in /*) ;; *) build=$root/$build ;; esac
out=$build/formal
mkdir -p "$out"
jobs=${FORMAL_JOBS:-2}
list=${FORMAL_LIST:-proofs}

command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }

# ----------------------------------------------------------------------------
# One proof: result line in $out/<id>.result
# ----------------------------------------------------------------------------
run_one() {
    local id=$1 file=$2 task=$3 limit=$4 listed=$5
    local dir=$out/$id log=$out/$id.log start seconds rc status trace line
    start=$(date +%s)
    timeout "$limit" nice sby -f -d "$dir" "$file" "$task" > "$log" 2>&1 < /dev/null
    rc=$?
    seconds=$(( $(date +%s) - start ))
    status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -1)
    if [ $rc -eq 124 ]; then
        status=TIMEOUT
        echo "SBY time-out after $limit s" >> "$log"
    fi
    if [ $rc -eq 0 ] && [ "$status" = PASS ]; then
        line="PASS $id ($file $task, $seconds s)"
        [ "$listed" = known ] && line="$line; listed as a known failure but now passes, so remove its mark in dv/formal/$list"
    else
        trace=$(sed -n 's/.*counterexample trace[^:]*: \(.*\)/\1/p' "$log" | head -1)
        line="${status:-ERROR} $id ($file $task, exit $rc, $seconds s${trace:+, trace $trace}; see $log)"
        [ "$listed" = known ] && line="KNOWN $line"
    fi
    echo "$line" > "$out/$id.result"
    echo "$line"
}

# ----------------------------------------------------------------------------
# Proof list, checked whole before any proof starts
# ----------------------------------------------------------------------------
ids=(); files=(); tasks=(); limits=(); marks=()
while read -r id file task limit listed; do
    case "$id" in ''|\#*) continue ;; esac
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
        continue
    fi
    case "$limit" in
        ''|*[!0-9]*) echo "formal: $id has no time limit in dv/formal/$list"; exit 1 ;;
    esac
    [ -f "$file" ] || { echo "formal: $id names $file, which is missing"; exit 1; }
    ids+=("$id"); files+=("$file"); tasks+=("$task"); limits+=("$limit"); marks+=("${listed:-}")
done < "$list"

# ----------------------------------------------------------------------------
# Proofs, at most $jobs at once, the longest limits first
# ----------------------------------------------------------------------------
for i in $(for i in "${!ids[@]}"; do echo "${limits[$i]} $i"; done | sort -k1,1nr -k2,2n | cut -d' ' -f2); do
    rm -f "$out/${ids[$i]}.result"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
        wait -n
    done
    run_one "${ids[$i]}" "${files[$i]}" "${tasks[$i]}" "${FORMAL_TIMEOUT:-${limits[$i]}}" \
        "${marks[$i]}" &
done
wait

# ----------------------------------------------------------------------------
# Summary in list order
# ----------------------------------------------------------------------------
passed=0; failed=0; known=0; failed_list=(); known_list=()
for id in "${ids[@]}"; do
    result=$(cat "$out/$id.result" 2> /dev/null || echo "ERROR $id (no result)")
    case "$result" in
        PASS*) passed=$((passed + 1)) ;;
        KNOWN*) known=$((known + 1)); known_list+=("$id") ;;
        *) failed=$((failed + 1)); failed_list+=("$id") ;;
    esac
done

echo "formal: $passed passed, $failed failed${failed_list[*]:+ (${failed_list[*]})}," \
    "$known listed known issues${known_list[*]:+ (${known_list[*]})}"
[ ${#ids[@]} -gt 0 ] || { echo "formal: no proof ran"; exit 1; }
[ $failed -eq 0 ]
