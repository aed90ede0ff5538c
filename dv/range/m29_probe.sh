#!/usr/bin/env bash
# usage: dv/range/m29_probe.sh [work folder]
# Shows why mutant M29 is neither killed nor equivalent. The mutated view loop
# of cmg_range_entries also visits index 4, reads bank[4] of a 4-entry bank for
# domain 0, and is copied here into a small module with its original.
# Verilator must print the same values for both loops, and eqy must fail,
# because by the language the out-of-range read is X.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${1:-$root/build/m29_probe}
rm -rf "$work"
mkdir -p "$work"
cd "$work"

line=$(awk '/function automatic tag_vec_t tag_view/ {found = 1} found && /index < Domains/ {print; exit}' \
  "$root/rtl/cmg_range_entries.sv")
test -n "$line"

make_view() {
  local name=$1 loop=$2
  cat > "$name.sv" <<SV
module $name (
    input  logic [3:0][7:0] bank,
    input  logic [1:0]      domain,
    output logic [7:0]      view
);
  localparam int unsigned Domains = 4;
  localparam int unsigned DomW = 2;
  always_comb begin
    view = bank[0];
$loop
      if (domain == DomW'(index)) begin
        view = bank[index];
      end
    end
  end
endmodule
SV
}
make_view view_gold "$line"
make_view view_gate "${line/index < Domains/index <= Domains}"
test "$(diff view_gold.sv view_gate.sv | grep -c '^>')" -eq 2

cat > tb.sv <<'SV'
module tb;
  logic [3:0][7:0] bank;
  logic [1:0] domain;
  logic [7:0] gold;
  logic [7:0] gate;
  view_gold u_gold (.bank(bank), .domain(domain), .view(gold));
  view_gate u_gate (.bank(bank), .domain(domain), .view(gate));
  initial begin
    bank = {8'd40, 8'd30, 8'd20, 8'd10};
    for (int index = 0; index < 4; index++) begin
      domain = 2'(index);
      #1;
      $display("domain %0d: original %0d, mutant %0d", index, gold, gate);
      if (gold != gate) $fatal(1, "verilator tells the mutant apart");
    end
    $finish;
  end
endmodule
SV
verilator --binary -Wno-fatal -Wno-lint -Wno-style tb.sv view_gold.sv view_gate.sv --top-module tb \
  -Mdir obj > verilator.log 2>&1
./obj/Vtb

cat > m29.eqy <<'EQY'
[gold]
read_slang view_gold.sv --top view_gold
rename view_gold view
prep -top view

[gate]
read_slang view_gate.sv --top view_gate
rename view_gate view
prep -top view

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EQY
if eqy -f m29.eqy -j 2 > eqy.log 2>&1; then
  echo "eqy proved the loops equivalent, which contradicts the X read"
  exit 1
fi
grep -q 'Failed to prove equivalence of partition view.view' eqy.log
echo "eqy: not equivalent (the mutant reads X for domain 0), as expected"
