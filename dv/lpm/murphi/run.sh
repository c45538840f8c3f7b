#!/bin/sh
# ============================================================================
# run.sh
# Build and check the Murphi models
# ============================================================================
#
# Usage: run.sh BUILD_DIR [MODEL ...]
# MURPHI_THREADS sets the checker threads (0 takes every core).

set -u

if [ $# -lt 1 ]; then
    echo "usage: $0 BUILD_DIR [MODEL ...]" >&2
    exit 2
fi

build=$1
shift
here=$(cd "$(dirname "$0")" && pwd)
threads=${MURPHI_THREADS:-0}

if [ $# -eq 0 ]; then
    set -- aks_update_protocol aks_rmw_pipeline
fi

for tool in rumur cc; do
    if ! command -v "$tool" >/dev/null 2>&1; then
        echo "run.sh: $tool not found" >&2
        exit 1
    fi
done

mkdir -p "$build" || exit 1

status=0
for model in "$@"; do
    src=$here/$model.m
    out=$build/$model
    if ! rumur --threads "$threads" --deadlock-detection stuck \
        --output "$out.c" "$src"; then
        echo "FAIL $model: rumur" >&2
        status=1
        continue
    fi
    if ! cc -O2 -mcx16 -o "$out" "$out.c" -lpthread; then
        echo "FAIL $model: cc" >&2
        status=1
        continue
    fi
    start=$(date +%s)
    "$out" >"$out.log" 2>&1
    result=$?
    end=$(date +%s)
    states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states,.*/\1/p' "$out.log")
    if [ $result -eq 0 ] && grep -q "No error found" "$out.log"; then
        echo "PASS $model: ${states:-?} states, $((end - start)) s"
    else
        echo "FAIL $model: see $out.log" >&2
        status=1
    fi
done

exit $status
