#!/usr/bin/env python3
"""usage: unit_reset.py NETLIST MODULE TESTBENCH

Writes a testbench that takes one unit's synthesized netlist from X through
rst_ni with every other input held at zero, and fails when a control output of
the unit is X or Z during the last reset cycle or in any of the cycles after
it. The other outputs are listed with their unknown bits but do not fail.
The CHI port's chi_rst_ni and the synchronized reset levels run_i and chi_run_i
fall and rise with rst_ni, and after the reset the port's partner brings both
links up, so that credits flow.
"""
import re
import sys

RESET_CYCLES = 16
CHECK_CYCLES = 32
ROUTER_PORTS = 5
EVENT_BITS = 10

# whole ports that are handshakes, levels or reset-value registers
CONTROL_NAME = re.compile(r"(valid|ready|done|room|used|pop|irq|wait_req|wake|doorbell)_o$")

# CHI pins other than the flits, and the CHI error strobe
CHI_CONTROL = re.compile(
    r"^chi_\w*(lcrdv|flitpend|flitv|linkactiveack|linkactivereq|sactive|err)_o$")

# resets and synchronized reset levels that fall and rise with rst_ni
RESETS = ("rst_ni", "chi_rst_ni", "run_i", "chi_run_i")

# Inputs driven after the reset, by module. The CHI partner asks for the receive link,
# acknowledges the transmit link a cycle after the port asks, and sends no flit. The
# zeroing has ended and the AMO unit holds no CHI operation, so REQ credits go out, and
# the bench fails unless both receive channels send one.
PARTNER = {
    "cmg_chi_port_top": {
        "raised": ["chi_rxlinkactivereq_i", "init_done_i", "chi_amo_idle_i"],
        "follow": [("chi_txlinkactiveack_i", "chi_txlinkactivereq_o")],
        "seen": ["chi_rxreq_lcrdv_o", "chi_rxdat_lcrdv_o"],
    },
}


def control_bits(name, width):
    """The bits of an output port that carry control, or None for a data port."""
    if CONTROL_NAME.search(name) or CHI_CONTROL.match(name) or name in ("credit_o", "cfg_o"):
        return list(range(width))

    # cmg_link_t per router port: valid is its top bit
    if name == "link_o":
        if width % ROUTER_PORTS:
            sys.exit(f"unit_reset: link_o is {width} bits, not {ROUTER_PORTS} links")
        link = width // ROUTER_PORTS
        return [port * link + link - 1 for port in range(ROUTER_PORTS)]

    # cmg_slice_event_t: eight event bits and one valid per wait source above the
    # 32-bit wait counts
    if name == "event_o":
        if (width - EVENT_BITS) % 33:
            sys.exit(f"unit_reset: event_o is {width} bits, not {EVENT_BITS} + 33 per wait source")
        sources = (width - EVENT_BITS) // 33
        return list(range(width - EVENT_BITS - sources, width))

    # cmg_axi_rsp_t: aw_ready, w_ready, b_valid, ar_ready and r_valid
    if name == "axi_rsp_o":
        if width != 90:
            sys.exit(f"unit_reset: axi_rsp_o is {width} bits, not 90")
        return [89, 88, 77, 76, 0]

    # cmg_apb_rsp_t: pready and pslverr
    if name == "apb_rsp_o":
        if width != 34:
            sys.exit(f"unit_reset: apb_rsp_o is {width} bits, not 34")
        return [33, 0]
    return None


def read_ports(path, module):
    ports = []
    inside = False
    with open(path) as netlist:
        for line in netlist:
            if re.match(rf"^module {re.escape(module)}\(", line):
                inside = True
                continue
            if not inside:
                continue
            match = re.match(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", line)
            if match:
                direction, high, low, name = match.groups()
                width = int(high) - int(low) + 1 if high else 1
                ports.append((direction, name, width))
            elif line.startswith("endmodule"):
                break
    if not ports:
        sys.exit(f"unit_reset: no ports of module {module} in {path}")
    return ports


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__.splitlines()[0])
    path, module, testbench = sys.argv[1:]
    ports = read_ports(path, module)
    names = [name for _, name, _ in ports]
    for needed in ("clk_i", "rst_ni"):
        if needed not in names:
            sys.exit(f"unit_reset: {module} has no {needed}")

    lines = ["`timescale 1ns / 1ps", "", "module tb_unit_reset;", "",
             "  integer errors;", "  integer unknown;", "  integer cycle;",
             "  reg clk_i;"]
    resets = [name for name in RESETS if name in names]
    lines += [f"  reg {name};" for name in resets]
    for direction, name, width in ports:
        if name == "clk_i" or name in resets:
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines += ["", f"  {module} u_dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines += ["  );", ""]

    checks = []
    for direction, name, width in ports:
        if direction != "output":
            continue
        bits = control_bits(name, width)
        if bits is None:
            checks.append(
                f"      if (((^{name}) === 1'bx)) $display(\"note: data output {name} has unknown "
                f"bits %b\", {name});")
            continue
        pick = "{" + ", ".join(f"{name}[{bit}]" for bit in bits) + "}"
        checks.append(
            f"      if (((^{pick}) === 1'bx)) begin\n"
            f"        $display(\"ERROR [cycle %0d] control output {name} unknown: %b\", cycle, {pick});\n"
            f"        unknown = unknown + 1;\n"
            f"      end")

    lines += ["  task check_outputs;", "    begin"] + checks + ["    end", "  endtask", ""]

    inputs = [name for direction, name, _ in ports
              if direction == "input" and name != "clk_i" and name not in resets]
    partner = PARTNER.get(module, {"raised": [], "follow": [], "seen": []})
    for name in partner["raised"] + [pin for pin, _ in partner["follow"]]:
        if name not in inputs:
            sys.exit(f"unit_reset: {module} has no input {name}")
    for name in [source for _, source in partner["follow"]] + partner["seen"]:
        if name not in names or name in inputs:
            sys.exit(f"unit_reset: {module} has no output {name}")
    lines += [f"  integer {name}_seen = 0;" for name in partner["seen"]]
    for pin, source in partner["follow"]:
        lines.append(f"  always @(posedge clk_i) if (rst_ni === 1'b1) {pin} <= {source};")
    if partner["follow"]:
        lines.append("")

    lines += ["  initial begin",
              "    errors = 0;",
              "    cycle = 0;",
              "    clk_i = 1'b0;"]
    lines += [f"    {name} = 1'b0;" for name in resets]
    lines += [f"    {name} = '0;" for name in inputs]
    lines += [f"    repeat ({2 * RESET_CYCLES}) #5 clk_i = ~clk_i;",
              "    #2;",
              "    unknown = 0;",
              "    check_outputs;",
              "    errors = errors + unknown;",
              "    #3;"]
    lines += [f"    {name} = 1'b1;" for name in resets + partner["raised"]]
    lines += [f"    for (cycle = 1; cycle <= {CHECK_CYCLES}; cycle = cycle + 1) begin",
              "      #5 clk_i = 1'b1;",
              "      #2 unknown = 0;",
              "      check_outputs;",
              "      errors = errors + unknown;"]
    lines += [f"      if ({name} === 1'b1) {name}_seen = 1;" for name in partner["seen"]]
    lines += ["      #3 clk_i = 1'b0;",
              "    end"]
    for name in partner["seen"]:
        lines += [f"    if ({name}_seen == 0) begin",
                  f"      $display(\"ERROR {name} never rose after the reset\");",
                  "      errors = errors + 1;",
                  "    end"]
    failure = "unknown control outputs" + (" or credits missing" if partner["seen"] else "")
    lines += ["    if (errors != 0) begin",
              f"      $display(\"FAIL: {module}, %0d {failure}\", errors);",
              "      $fatal(1);",
              "    end",
              f"    $display(\"PASS: {module} left reset with every control output known\");",
              "    $finish;",
              "  end", "", "endmodule", ""]
    with open(testbench, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main()
