#!/usr/bin/env bash
# usage: dv/formal/mutants/m12_eqy.sh [work folder]
# Proves mutant M12 equivalent to cmg_noc_ni, with and without a slice. The
# mutant runs the credit_ready loop once more, for a fourth class, and the
# write of that pass falls outside the vector and is dropped.
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
work=${1:-$root/build/eqy_m12}
rm -rf "$work"
mkdir -p "$work"
cd "$work"

cp "$root/rtl/cmg_pkg.sv" "$root/rtl/cmg_fifo.sv" "$root/rtl/cmg_noc_rr_arb.sv" "$root/rtl/cmg_noc_ni.sv" .
line=$(awk '/credit_ready\[vc\] = credit_q\[vc\]/ {print FNR - 1; exit}' cmg_noc_ni.sv)
test -n "$line"
awk -v n="$line" 'FNR == n {sub(/vc < NumClasses/, "vc <= NumClasses")} {print}' \
  cmg_noc_ni.sv > cmg_noc_ni_m12.sv
test "$(diff cmg_noc_ni.sv cmg_noc_ni_m12.sv | grep -c '^>')" -eq 1
grep -q 'vc <= NumClasses' cmg_noc_ni_m12.sv

for slice in 0 1; do
  cat > m12_slice$slice.eqy <<EOF2
[gold]
read_slang -D SYNTHESIS cmg_pkg.sv cmg_fifo.sv cmg_noc_rr_arb.sv cmg_noc_ni.sv --top cmg_noc_ni -G HasSlice=$slice
prep -top cmg_noc_ni

[gate]
read_slang -D SYNTHESIS cmg_pkg.sv cmg_fifo.sv cmg_noc_rr_arb.sv cmg_noc_ni_m12.sv --top cmg_noc_ni -G HasSlice=$slice
prep -top cmg_noc_ni

[strategy sat]
use sat
depth 2
EOF2
  eqy -f m12_slice$slice.eqy -j 2
done
