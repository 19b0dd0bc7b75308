#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run testbenches and count results
# ============================================================================
# Usage: run_tests.sh [test ...]   (default: every dv/tb/*/files.f)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
: "${SIM:?SIM must name the simulator command}"
build=${BUILD:-build}
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
    for f in dv/tb/*/files.f; do tests+=("$(basename "$(dirname "$f")")"); done
fi

passed=0; failed=0; known=0; known_list=()
for t in "${tests[@]}"; do
    dir=dv/tb/$t
    out=$build/test-$t
    mkdir -p "$out"
    seeds=1
    [ -f "$dir/seeds" ] && seeds=$(grep -v '^#' "$dir/seeds" | tr '\n' ' ')
    args=()
    [ -f "$dir/plusargs" ] && read -r -a args < <(grep -v '^#' "$dir/plusargs" | tr '\n' ' ')
    ok=1
    if [ -x "$dir/prep" ]; then
        if ! "$dir/prep" "$out" > "$out/prep.log" 2>&1; then
            echo "FAIL $t: input preparation failed (see $out/prep.log)"; ok=0
        fi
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
            echo "PASS $t seed $s ($checks checks)"
        fi
    done
    if [ $ok -eq 1 ]; then
        passed=$((passed + 1))
    elif [ -f "$dir/KNOWN_ISSUE" ]; then
        known=$((known + 1)); known_list+=("$t: $(head -1 "$dir/KNOWN_ISSUE")")
    else
        failed=$((failed + 1))
    fi
done

for k in "${known_list[@]+"${known_list[@]}"}"; do echo "KNOWN ISSUE $k"; done
echo "known issues: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
