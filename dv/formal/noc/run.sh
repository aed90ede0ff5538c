#!/usr/bin/env bash
# usage: dv/formal/noc/run.sh [build dir], from the repository root
set -eu
out=${1:-build/noc/formal}
mkdir -p "$out"
sby -f -d "$out/noc_credit" dv/formal/noc/noc_credit.sby
