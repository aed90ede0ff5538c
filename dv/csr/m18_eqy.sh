#!/usr/bin/env bash
# usage: dv/csr/m18_eqy.sh [work folder]
# Proves mutant M18 equivalent to cmg_csr. The mutant makes COUNTER_CLEAR
# readable, and a read of it still returns zero because read_data is zero there.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${1:-$root/build/eqy_m18}
rm -rf "$work"
mkdir -p "$work"
cd "$work"

cp "$root/rtl/cmg_pkg.sv" "$root/rtl/cmg_csr.sv" .
line=$(awk '/CsrCounterClear: begin/ {found = 1} found && /readable = 1.b0;/ {print FNR; exit}' cmg_csr.sv)
test -n "$line"
awk -v n="$line" 'FNR == n {sub(/1.b0/, "1'"'"'b1")} {print}' cmg_csr.sv > cmg_csr_m18.sv
test "$(diff cmg_csr.sv cmg_csr_m18.sv | grep -c '^>')" -eq 1

# read_data and readable are kept out of the matching, so that the partition of
# the read register sees that read_data is zero at COUNTER_CLEAR
cat > m18.eqy <<'EOF'
[gold]
read_slang cmg_pkg.sv cmg_csr.sv --top cmg_csr
prep -top cmg_csr

[gate]
read_slang cmg_pkg.sv cmg_csr_m18.sv --top cmg_csr
prep -top cmg_csr

[match cmg_csr]
gold-nomatch read_data
gate-nomatch read_data
gold-nomatch readable
gate-nomatch readable

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
EOF

eqy -f m18.eqy -j 2
