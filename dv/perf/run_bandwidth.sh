#!/usr/bin/env bash
# ============================================================================
# run_bandwidth.sh : reference bandwidth with the L2 on and bypassed
# ============================================================================
# Usage: run_bandwidth.sh [case ...]   (default: the P and IBBP CABAC cases)
# Each case runs twice, with the L2 and recompression on and with both
# bypassed. At most PERF_JOBS simulations run at once (default 2).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
: "${SIM:?SIM must name the simulator command}"
build=${BUILD:-build}/perf_bw
jobs=${PERF_JOBS:-2}
cases=("$@")
[ ${#cases[@]} -eq 0 ] && cases=(perf_p_cabac perf_p_cavlc perf_ibbp_cabac)

run_one() {
    local name=$1 mode=$2 out=$build/$1_$2
    rm -rf "$out"
    mkdir -p "$out"
    if ! python3 dv/perf/bw_host.py "$name" "$out" "$mode" > "$out/prep.log" 2>&1; then
        echo "PERF_ERROR input preparation failed" > "$out/sim.log"
        return
    fi
    timeout "${PERF_TIMEOUT:-3600}" $SIM -F dv/perf/files.f --top tb_perf --seed 1 \
        "+out_dir=$out" +max_cycles=20000000 > "$out/sim.log" 2>&1
    echo "PERF_EXIT $?" >> "$out/sim.log"
}

runs=()
for name in "${cases[@]}"; do
    for mode in on bypass; do
        while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
        echo "running $name $mode"
        run_one "$name" "$mode" &
        runs+=("${name}_$mode")
    done
done
wait

python3 dv/perf/bw_report.py "$build" "${cases[@]}"
