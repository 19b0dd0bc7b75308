#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run testbenches in parallel and count results
# ============================================================================
# Usage: run_tests.sh [test ...]   (default: every dv/tb/*/files.f)
# JOBS sets the number of tests run at once (default: the number of CPUs).
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
: "${SIM:?SIM must name the simulator command}"
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
    for f in dv/tb/*/files.f; do tests+=("$(basename "$(dirname "$f")")"); done
fi

# ----------------------------------------------------------------------------
# One test, all of its seeds; the verdict goes to its result file
# ----------------------------------------------------------------------------
run_one() {
    local t=$1 dir=dv/tb/$1 out=$build/test-$1
    local seeds=1 args=() extra=() serial=() ok=1 s log rc checks begin
    mkdir -p "$out"
    [ -f "$dir/seeds" ] && seeds=$(grep -v '^#' "$dir/seeds" | tr '\n' ' ')
    [ -f "$dir/plusargs" ] && read -r -a args < <(grep -v '^#' "$dir/plusargs" | tr '\n' ' ')
    {
        if [ ! -f "$dir/files.f" ]; then
            echo "FAIL $t: no such test"; ok=0
        elif [ -x "$dir/prep" ] && ! "$dir/prep" "$out" > "$out/prep.log" 2>&1; then
            echo "FAIL $t: input preparation failed (see $out/prep.log)"; ok=0
        fi
        for s in $seeds; do
            [ $ok -eq 1 ] || break
            log=$out/seed$s.log
            extra=()
            # A random start state: the file names the module whose state is drawn.
            if [ -f "$dir/random_state" ]; then
                : "${SIM_RANDOM:?SIM_RANDOM must give the random-state options}"
                read -r -a extra < <(printf -- "$SIM_RANDOM\n" "$s" "$(head -1 "$dir/random_state")")
            fi
            # Runs in parallel take one thread each, because a run's own
            # threads then only add to the load.
            [ "$jobs" -gt 1 ] && [ -n "${SIM_SERIAL:-}" ] && read -r -a serial <<< "$SIM_SERIAL" \
                && extra+=("${serial[@]}")
            begin=$(date +%s)
            timeout "${TEST_TIMEOUT:-1200}" $SIM -F "$dir/files.f" --top "tb_$t" --seed "$s" \
                "${extra[@]+"${extra[@]}"}" "+out_dir=$out" "${args[@]+"${args[@]}"}" > "$log" 2>&1
            rc=$?
            checks=$(sed -n 's/^TEST PASSED checks=\([0-9]*\).*/\1/p' "$log" | tail -1)
            if [ $rc -eq 124 ]; then
                echo "FAIL $t seed $s: timed out (see $log)"; ok=0
            elif [ -n "${SIM_BUILD_ERROR:-}" ] && grep -Eq "$SIM_BUILD_ERROR" "$log"; then
                echo "FAIL $t seed $s: did not build (see $log)"; ok=0
            elif [ $rc -ne 0 ] || [ -z "$checks" ] || [ "$checks" -eq 0 ]; then
                echo "FAIL $t seed $s (exit $rc, checks ${checks:-none}; see $log)"; ok=0
            else
                echo "PASS $t seed $s ($checks checks, $(( $(date +%s) - begin )) s)"
            fi
        done
        if [ $ok -eq 1 ]; then
            echo "RESULT pass"
        elif [ -f "$dir/KNOWN_ISSUE" ]; then
            echo "RESULT known $(head -1 "$dir/KNOWN_ISSUE")"
        else
            echo "RESULT fail"
        fi
    } > "$out/result" 2>&1
}

# ----------------------------------------------------------------------------
# Run at most JOBS tests at once, longest first
# ----------------------------------------------------------------------------
# The tests of dv/long_tests start first, in its order, so that none of
# them starts last and holds up the end of the run.
order=()
if [ -f dv/long_tests ]; then
    while read -r t _; do
        case "$t" in ''|\#*) continue ;; esac
        printf '%s\n' "${tests[@]}" | grep -qx "$t" && order+=("$t")
    done < dv/long_tests
fi
# The others follow, those of the whole design ahead of the unit tests, which
# are all short.
for kind in large unit; do
    for t in "${tests[@]}"; do
        printf '%s\n' "${order[@]+"${order[@]}"}" | grep -qx "$t" && continue
        if grep -q 'lv_vdec_\(full\|edge\)\.f' "dv/tb/$t/files.f" 2> /dev/null; then
            [ $kind = large ] && order+=("$t")
        else
            [ $kind = unit ] && order+=("$t")
        fi
    done
done

for t in "${order[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    run_one "$t" &
done
wait

passed=0; failed=0; known=0
for t in "${tests[@]}"; do
    result=$build/test-$t/result
    grep -v '^RESULT' "$result"
    case "$(sed -n 's/^RESULT //p' "$result")" in
        pass) passed=$((passed + 1)) ;;
        known*) known=$((known + 1)) ;;
        *) failed=$((failed + 1)) ;;
    esac
done
for t in "${tests[@]}"; do
    sed -n "s/^RESULT known \(.*\)/KNOWN ISSUE $t: \1/p" "$build/test-$t/result"
done
echo "known issues: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
