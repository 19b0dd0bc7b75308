#!/usr/bin/env bash
# ============================================================================
# run_perf.sh : run the performance streams and print the table
# ============================================================================
# Usage: run_perf.sh [run ...]
# A run is a case of PERF_MANIFEST, or CASE:BYTES for record rings of BYTES
# instead of the host model's 64 KB, followed by @one for a build with one
# engine, @bypass for the L2 and recompression bypassed, @l2 for the L2 on
# with recompression off and @edge for the edge build. The default is every
# case, then the CABAC I stream again with 1 MB rings, then the long IBBP
# stream bypassed, on one engine, on one engine bypassed and on the edge
# build. At most
# PERF_JOBS simulations run at once (default 2).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
: "${SIM:?SIM must name the simulator command}"
build=${BUILD:-build}/perf
jobs=${PERF_JOBS:-2}
cases=("$@")
if [ ${#cases[@]} -eq 0 ]; then
    read -r -a cases < <(grep -v '^#' dv/tests/cases/PERF_MANIFEST | awk '{print $1}' | sort -u |
                         tr '\n' ' ')
    cases+=(perf_i_cabac:1048576 perf_ibbp_long@bypass perf_ibbp_long@one
            perf_ibbp_long@one@bypass perf_ibbp_long@edge)
fi

# Folder of a run: perf_i_cabac:1048576 is perf_i_cabac_ring1048576 and
# perf_ibbp_cabac@one@bypass is perf_ibbp_cabac_one_bypass.
folder_of() {
    local folder=${1/:/_ring}
    echo "${folder//@/_}"
}

# ----------------------------------------------------------------------------
# One case: host model inputs, then the simulation
# ----------------------------------------------------------------------------
run_one() {
    local base=${1%%@*} options=@${1#*@} out=$build/$(folder_of "$1")
    local name=${base%%:*} ring=${base#*:} list=dv/perf/files.f bypass=
    [ "$ring" = "$base" ] && ring=-
    [ "$options" = "@$1" ] && options=
    case "$options@" in *@one@*) list=dv/perf/files_one_re.f ;; esac
    case "$options@" in *@bypass@*) bypass=bypass ;; esac
    case "$options@" in *@l2@*) bypass=l2 ;; esac
    case "$options@" in *@edge@*) list=dv/perf/files_edge.f bypass=edge ;; esac
    rm -rf "$out"
    mkdir -p "$out"
    if ! python3 dv/perf/perf_host.py "$name" "$out" "$ring" $bypass > "$out/prep.log" 2>&1; then
        echo "PERF_ERROR input preparation failed" > "$out/sim.log"
        return
    fi
    timeout "${PERF_TIMEOUT:-3600}" $SIM -F "$list" --top tb_perf --seed 1 \
        "+out_dir=$out" +max_cycles=20000000 > "$out/sim.log" 2>&1
    echo "PERF_EXIT $?" >> "$out/sim.log"
}

for name in "${cases[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    echo "running $name"
    run_one "$name" &
done
wait

folders=()
for name in "${cases[@]}"; do folders+=("$(folder_of "$name")"); done
python3 dv/perf/perf_report.py "$build" "${folders[@]}"
report=$?

# Chroma samples of the widest case that the MB row edge filter rewrites
echo
python3 dv/perf/row_edge_check.py max_width || exit 1
exit $report
