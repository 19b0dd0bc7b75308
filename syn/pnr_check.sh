#!/usr/bin/env bash
# ============================================================================
# pnr_check.sh : pass or fail a routed block from its reports
# ============================================================================
# Usage: pnr_check.sh FLOW_DIR
set -u
dir=$1
report=$(ls "$dir"/reports/asap7/*/base/lv_signoff.rpt 2>/dev/null | head -1)
drc=$(ls "$dir"/reports/asap7/*/base/5_route_drc.rpt 2>/dev/null | head -1)
if [ -z "$report" ]; then
    echo "FAIL: no slack report in $dir"; exit 1
fi
cat "$report"
fail=0

# slack per corner, setup then hold
for corner in WC BC; do
    slacks=$(sed -n "/^corner $corner\$/,/^\(corner\|unrouted\) /p" "$report" \
        | awk '/^clk / { print (n++ == 0 ? "setup" : "hold"), $2 }')
    if [ "$(echo "$slacks" | wc -l)" -ne 2 ]; then
        echo "FAIL: corner $corner has no setup and hold slack"; fail=1; continue
    fi
    while read -r kind value; do
        if awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
            echo "FAIL: corner $corner $kind slack $value"; fail=1
        fi
    done <<< "$slacks"
done

# every net routed
unrouted=$(sed -n 's/^unrouted nets \([0-9]*\)$/\1/p' "$report")
if [ -z "$unrouted" ] || [ "$unrouted" -ne 0 ]; then
    echo "FAIL: unrouted nets ${unrouted:-unknown}"; fail=1
fi

# no router DRC violation
if [ -z "$drc" ]; then
    echo "FAIL: no DRC report"; fail=1
elif [ -s "$drc" ]; then
    echo "FAIL: router DRC violations in $drc"; fail=1
fi

[ $fail -eq 0 ] && echo "PASS: routed, no DRC violation, no negative slack at WC and BC"
exit $fail
