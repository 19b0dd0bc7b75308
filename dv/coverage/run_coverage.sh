#!/usr/bin/env bash
# ============================================================================
# run_coverage.sh : line and branch coverage of the RTL
# ============================================================================
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
VERILATOR=${VERILATOR:-verilator}
cov=${BUILD:-build}/cov
jobs=${COV_JOBS:-3}
start=$(date +%s)
mkdir -p "$cov"

# ----------------------------------------------------------------------------
# Test set
# ----------------------------------------------------------------------------
# Every test with a file list runs. Tests with a KNOWN_ISSUE file fail in the
# simulator too and are left out, and the list of them is printed with the
# figures.
tests=() known=()
for f in dv/tb/*/files.f; do
    t=$(basename "$(dirname "$f")")
    if [ -f "dv/tb/$t/KNOWN_ISSUE" ]; then known+=("$t"); else tests+=("$t"); fi
done
[ $# -gt 0 ] && tests=("$@")

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# Testbenches whose file list and top module differ only by the test name
# share one model, because the prep inputs alone steer them. Comments are
# ignored in the comparison. The tests of dv/coverage/shared run on the model
# named there, whose design and stimulus are the same.
declare -A model_of=() first_of=() shared=()
while read -r t m _; do
    case "$t" in ''|\#*) continue ;; esac
    shared[$t]=$m
done < dv/coverage/shared
models=()
for t in "${tests[@]}"; do
    [ -n "${shared[$t]:-}" ] && continue
    key=$(cat "dv/tb/$t/files.f" "dv/tb/$t/tb_$t.sv" 2>/dev/null \
          | sed -e 's#//.*##' -e "s/$t/NAME/g" -e '/^[[:space:]]*$/d' | md5sum | cut -c1-12)
    if [ -z "${first_of[$key]:-}" ]; then
        first_of[$key]=$t
        models+=("$t")
    fi
    model_of[$t]=${first_of[$key]}
done
for t in "${tests[@]}"; do
    [ -n "${shared[$t]:-}" ] || continue
    model_of[$t]=${model_of[${shared[$t]}]:-}
    if [ -z "${model_of[$t]}" ]; then
        echo "FAIL coverage: $t runs on the model of ${shared[$t]}, which is not in the run"
        exit 1
    fi
done

# The initialisation code is compiled without optimisation, because gcc
# takes over ten minutes on it at -O1 and it runs once.
VFLAGS=(--binary --timing --coverage-line --coverage-user -Wno-fatal
        --x-assign fast --x-initial unique
        -MAKEFLAGS "OPT_FAST=${COV_OPT:--O1} OPT_SLOW=-O0 OPT_GLOBAL=-O1")

# Models of the whole design also carry the cover points of the test plan.
is_large() {
    grep -q 'lv_vdec_\(full\|edge\)\.f' "dv/tb/$1/files.f" 2>/dev/null
}

build_one() {
    local t=$1 obj=$cov/obj-$1 extra=() begin
    begin=$(date +%s)
    mkdir -p "$obj"
    if [ ! -f "dv/tb/$t/files.f" ]; then
        echo "FAIL $t: no such test" > "$obj/build.result"; return
    fi
    is_large "$t" && extra=(dv/coverage/lv_cover_points.sv)
    if "$VERILATOR" "${VFLAGS[@]}" --build-jobs 1 -F "dv/tb/$t/files.f" \
           "${extra[@]+"${extra[@]}"}" --top-module "tb_$t" -Mdir "$obj" \
           > "$obj/build.log" 2>&1 && [ -x "$obj/Vtb_$t" ]; then
        echo "$(( $(date +%s) - begin ))" > "$obj/build.time"
        echo ok > "$obj/build.result"
    else
        echo "FAIL $t: did not build under Verilator (see $obj/build.log)" > "$obj/build.result"
    fi
}

# ----------------------------------------------------------------------------
# Order of builds and runs
# ----------------------------------------------------------------------------
# The models of the whole design build first, the one that most tests share
# ahead of the others, and the unit models after them. The runs start in the
# order of dv/long_tests, then the other tests of the whole design and last
# the unit tests, which are all short.
declare -A users=()
for t in "${tests[@]}"; do
    users[${model_of[$t]}]=$(( ${users[${model_of[$t]}]:-0} + 1 ))
done
large=() small=()
while read -r _ m; do
    rm -f "$cov/obj-$m/build.result"
    if is_large "$m"; then large+=("$m"); else small+=("$m"); fi
done < <(for m in "${models[@]}"; do echo "${users[$m]} $m"; done | sort -k1,1nr -k2,2)

order=()
if [ -f dv/long_tests ]; then
    while read -r t _; do
        case "$t" in ''|\#*) continue ;; esac
        [ -n "${model_of[$t]:-}" ] && order+=("$t")
    done < dv/long_tests
fi
for kind in large unit; do
    for t in "${tests[@]}"; do
        printf '%s\n' "${order[@]+"${order[@]}"}" | grep -qx "$t" && continue
        if is_large "$t"; then
            [ $kind = large ] && order+=("$t")
        else
            [ $kind = unit ] && order+=("$t")
        fi
    done
done

# ----------------------------------------------------------------------------
# Runs, with the prep inputs, seeds and plusargs of run_tests.sh
# ----------------------------------------------------------------------------
run_one() {
    local t=$1 dir=dv/tb/$1 out=$cov/test-$1 model=${model_of[$1]}
    local bin=$cov/obj-$model/Vtb_$model seeds=1 args=() extra=() ok=1 s log rc checks begin
    rm -rf "$out"
    mkdir -p "$out"
    [ -f "$dir/seeds" ] && seeds=$(grep -v '^#' "$dir/seeds" | tr '\n' ' ')
    [ -f "$dir/plusargs" ] && read -r -a args < <(grep -v '^#' "$dir/plusargs" | tr '\n' ' ')
    {
        if [ "$(cat "$cov/obj-$model/build.result" 2>/dev/null)" != ok ]; then
            echo "FAIL $t: model $model did not build (see $cov/obj-$model/build.log)"; ok=0
        elif [ -x "$dir/prep" ] && ! "$dir/prep" "$out" > "$out/prep.log" 2>&1; then
            echo "FAIL $t: input preparation failed (see $out/prep.log)"; ok=0
        fi
        for s in $seeds; do
            [ $ok -eq 1 ] || break
            log=$out/seed$s.log
            # Verilator draws the random start state of the whole model, not
            # only of the module that random_state names.
            extra=(+verilator+seed+$s)
            [ -f "$dir/random_state" ] && extra+=(+verilator+rand+reset+2)
            begin=$(date +%s)
            # The testbench's cycle watchdog bounds every run. The wall-clock
            # limit is only a guard, twice that of the simulator runs, because
            # a coverage model runs slower and shares the machine with up to
            # eight jobs.
            timeout "${TEST_TIMEOUT:-2400}" "$bin" "${extra[@]}" "+out_dir=$out" \
                "${args[@]+"${args[@]}"}" "+verilator+coverage+file+$out/seed$s.dat" \
                > "$log" 2>&1
            rc=$?
            checks=$(sed -n 's/^TEST PASSED checks=\([0-9]*\).*/\1/p' "$log" | tail -1)
            if [ $rc -eq 124 ]; then
                echo "FAIL $t seed $s: timed out (see $log)"; ok=0
            elif [ $rc -ne 0 ] || [ -z "$checks" ] || [ "$checks" -eq 0 ]; then
                echo "FAIL $t seed $s (exit $rc, checks ${checks:-none}; see $log)"; ok=0
            elif [ ! -s "$out/seed$s.dat" ]; then
                echo "FAIL $t seed $s: no coverage data"; ok=0
            else
                echo "PASS $t seed $s ($checks checks, $(( $(date +%s) - begin )) s)"
            fi
        done
        [ $ok -eq 1 ] && echo "RESULT pass" || echo "RESULT fail"
    } > "$out/result" 2>&1
}

# ----------------------------------------------------------------------------
# Builds and runs on one pool of jobs
# ----------------------------------------------------------------------------
# A free job takes the next build, and else the next run whose model is built.
# Each build compiles on one job, because a model costs the same CPU time in
# one compiler process as in several. At most COV_LARGE_BUILDS (3) models of
# the whole design build at once, because each peaks at about 3 GB. A number
# written to $cov/jobs replaces COV_JOBS while the run goes on, so that CI can
# hand coverage the CPUs of the stages that have ended.
large_max=${COV_LARGE_BUILDS:-3}
rm -f "$cov/jobs"
declare -A large_pid=()
running=() next_large=0 next_small=0 pending=("${order[@]}")
while [ $next_small -lt ${#small[@]} ] || [ ${#pending[@]} -gt 0 ]; do
    [ -s "$cov/jobs" ] && jobs=$(cat "$cov/jobs")
    alive=() large_running=0
    for pid in "${running[@]+"${running[@]}"}"; do
        kill -0 "$pid" 2> /dev/null || continue
        alive+=("$pid")
        [ -n "${large_pid[$pid]:-}" ] && large_running=$((large_running + 1))
    done
    running=("${alive[@]+"${alive[@]}"}")

    while [ ${#running[@]} -lt "$jobs" ]; do
        if [ $next_large -lt ${#large[@]} ] && [ $large_running -lt "$large_max" ]; then
            build_one "${large[$next_large]}" &
            large_pid[$!]=1
            next_large=$((next_large + 1))
            large_running=$((large_running + 1))
        elif [ $next_small -lt ${#small[@]} ]; then
            build_one "${small[$next_small]}" &
            next_small=$((next_small + 1))
        else
            break
        fi
        running+=($!)
    done

    later=()
    for t in "${pending[@]+"${pending[@]}"}"; do
        if [ ${#running[@]} -lt "$jobs" ] && [ -f "$cov/obj-${model_of[$t]}/build.result" ]; then
            run_one "$t" &
            running+=($!)
        else
            later+=("$t")
        fi
    done
    pending=("${later[@]+"${later[@]}"}")
    sleep 2
done
wait
for m in "${large[@]+"${large[@]}"}" "${small[@]+"${small[@]}"}"; do
    echo "model $m: ${users[$m]} tests, built in $(cat "$cov/obj-$m/build.time" 2> /dev/null || echo '?') s"
done
echo "built ${#models[@]} models and ran ${#tests[@]} tests in $(( $(date +%s) - start )) s"

# ----------------------------------------------------------------------------
# Verdicts and merge
# ----------------------------------------------------------------------------
# A test that fails only under Verilator may be listed in known_misses as
# test:NAME with its reason. It is then printed as a known issue, and its data
# is left out of the figures.
passed=0 failed=0 listed=0 dats=()
for t in "${tests[@]}"; do
    grep -v '^RESULT' "$cov/test-$t/result"
    reason=$(sed -n "s/^test:$t[[:space:]]\+//p" dv/coverage/known_misses)
    if grep -q '^RESULT pass' "$cov/test-$t/result"; then
        passed=$((passed + 1))
        for d in "$cov/test-$t"/seed*.dat; do dats+=("$d"); done
        [ -n "$reason" ] && echo "NOTE coverage: listed test $t passes now, so its entry can go"
    elif [ -n "$reason" ]; then
        listed=$((listed + 1))
        echo "KNOWN ISSUE coverage: $t is not in the figures ($reason)"
    else
        failed=$((failed + 1))
    fi
done
for t in "${known[@]+"${known[@]}"}"; do
    echo "NOT RUN $t: known issue, $(head -1 "dv/tb/$t/KNOWN_ISSUE")"
done

rc=0
rm -f "$cov/merged.dat"
if [ ${#dats[@]} -eq 0 ]; then
    echo "FAIL coverage: no test passed, so there is no coverage data"
    rc=1
else
    verilator_coverage --write "$cov/merged.dat" "${dats[@]}" > "$cov/merge.log" 2>&1 ||
        { echo "FAIL coverage: merge failed (see $cov/merge.log)"; rc=1; }
fi
if [ $rc -eq 0 ]; then
    python3 dv/coverage/report.py --data "$cov/merged.dat" --exclusions dv/coverage/exclusions \
        --known dv/coverage/known_misses \
        --out "$cov/report.txt" || rc=1
fi
echo "coverage run took $(( $(date +%s) - start )) s"
echo "known issues: $listed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] || rc=1
exit $rc
