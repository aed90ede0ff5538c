#!/usr/bin/env bash
# usage: dv/formal/mutants/m07_equiv.sh [work folder]
# Proves mutant M07 equivalent to cmg_gate_ctl from reset. The mutant drops the
# lone ~wait_held_i and irq_i terms of req_fall. While wait_req_q is high, held_q
# is high too, so a fall of wait_held_i or an interrupt also raises wake_rise,
# which req_fall still contains.
# eqy cannot show this, because it compares the two designs from any equal
# register state and the invariant above holds only in states reached from
# reset. The proof is a SymbiYosys miter instead, by k-induction from reset.
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
work=${1:-$root/build/equiv_m07}
rm -rf "$work"
mkdir -p "$work"
cd "$work"

cp "$root/rtl/cmg_gate_ctl.sv" .
line=$(awk '/assign req_fall = ~wait_held_i \| irq_i/ {print FNR; exit}' cmg_gate_ctl.sv)
test -n "$line"
awk -v n="$line" 'FNR == n {sub(/~wait_held_i \| irq_i/, "~wait_held_i \\& irq_i")} {print}' \
  cmg_gate_ctl.sv | sed -e 's/^module cmg_gate_ctl /module cmg_gate_ctl_m07 /' > cmg_gate_ctl_m07.sv
test "$(diff cmg_gate_ctl.sv cmg_gate_ctl_m07.sv | grep -c '^>')" -eq 2
grep -q 'assign req_fall = ~wait_held_i & irq_i | clear_i' cmg_gate_ctl_m07.sv

cat > m07_miter.sv <<'EOF2'
module m07_miter (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic wait_held_i,
    input logic irq_i,
    input logic bus_idle_i,
    input logic bus_valid_i,
    input logic r_done_i,
    input logic wait_ack_i
);

  logic gold_wait_req;
  logic gold_wake;
  logic gold_freeze;
  logic gate_wait_req;
  logic gate_wake;
  logic gate_freeze;
  logic first_q = 1'b1;

  cmg_gate_ctl u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .wait_held_i(wait_held_i),
      .irq_i      (irq_i),
      .bus_idle_i (bus_idle_i),
      .bus_valid_i(bus_valid_i),
      .r_done_i   (r_done_i),
      .wait_ack_i (wait_ack_i),
      .wait_req_o (gold_wait_req),
      .wake_o     (gold_wake),
      .freeze_o   (gold_freeze)
  );

  cmg_gate_ctl_m07 u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .wait_held_i(wait_held_i),
      .irq_i      (irq_i),
      .bus_idle_i (bus_idle_i),
      .bus_valid_i(bus_valid_i),
      .r_done_i   (r_done_i),
      .wait_ack_i (wait_ack_i),
      .wait_req_o (gate_wait_req),
      .wake_o     (gate_wake),
      .freeze_o   (gate_freeze)
  );

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!first_q) begin
      assert (gold_wait_req == gate_wait_req);
      assert (gold_wake == gate_wake);
      assert (gold_freeze == gate_freeze);
      assert (u_gold.held_q == u_gate.held_q);
      assert (u_gold.read_owed_q == u_gate.read_owed_q);
      assert (!u_gold.wait_req_q || u_gold.held_q);
    end
  end

endmodule
EOF2

cat > m07.sby <<'EOF2'
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top m07_miter cmg_gate_ctl.sv cmg_gate_ctl_m07.sv m07_miter.sv
prep -top m07_miter

[files]
cmg_gate_ctl.sv
cmg_gate_ctl_m07.sv
m07_miter.sv
EOF2

sby -f m07.sby
