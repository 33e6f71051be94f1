#!/usr/bin/env python3
# ============================================================================
# stk_gate_tb.py
# Writes the gate-level reset testbench of a unit
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
import tempfile

RESET_CYCLES = 5
IDLE_CYCLES = 20
RANDOM_CYCLES = 500

# ---- Expected values after reset -------------------------------------------
# Values the unit must show while every input is held at zero after reset,
# because reset clears every queue, buffer state and register (interface
# specification, section 11). A name with a field takes the field of the
# port's type.
# Every output is also checked to be known in every cycle after reset, except
# that a data output named under "when" is checked only while its qualifier
# is high, because the unit holds it in data registers without reset.

UNITS = {
    "stk_power": {
        "types": {"cmd_o": "stk_pkg::stk_row_cmd_t"},
        "reset": {
            "hold_o": 0,
            "flush_o": 0,
            "self_refresh_o": 0,
            "cmd_o.valid": 0,
            "state_o": 0,
        },
    },
    "stk_init": {
        "types": {"cmd_o": "stk_pkg::stk_row_cmd_t"},
        "reset": {
            "phy_init_req_o": 0,
            "cmd_o.valid": 0,
            "busy_o": 0,
            "done_o": 0,
            "fail_o": 0,
        },
    },
    "stk_ref": {
        "types": {"ref_req_o": "stk_pkg::stk_ref_req_t"},
        "reset": {
            "ref_req_o.valid": 0,
            "owed_o": 0,
            "overrun_o": 0,
        },
    },
    "stk_ecc_enc": {
        "reset": {
            "valid_o": 0,
        },
        "when": {
            "word_o": "valid_o",
            "tag_o": "valid_o",
        },
    },
    "stk_elog": {
        "reset": {
            "count_o": 0,
            "drops_o": 0,
            "overflow_o": 0,
        },
        "when": {
            "head_o": "|count_o",
        },
    },
    "stk_scrub": {
        "reset": {
            "scrub_valid_o": 0,
            "pass_pulse_o": 0,
            "elog_count_o": 0,
            "elog_drops_o": 0,
            "elog_overflow_o": 0,
        },
        "when": {
            "elog_head_o": "|elog_count_o",
        },
    },
    "stk_amap": {
        "reset": {
            "valid_o": 0,
        },
        "when": {
            "phys_o": "valid_o",
            "in_window_o": "valid_o",
            "side_o": "valid_o",
        },
    },
    "stk_xbar": {
        "reset": {
            "take_o": 0,
            "port_rsp_valid_o": 0,
        },
        "when": {
            "take_port_o": "|take_o",
            "port_rsp_o": "|port_rsp_valid_o",
        },
    },
    "stk_chan_rsp": {
        "reset": {
            "avail_o": 0,
            "rsp_valid_o": 0,
            "credit_return_o": 0,
            "empty_o": 1,
        },
        "when": {
            "rsp_o": "rsp_valid_o",
        },
    },
    "stk_poison_rec": {
        "reset": {
            "rd_hit_o": 0,
            "overflow_o": 0,
            "count_o": 0,
        },
    },
    "stk_rmw": {
        "types": {
            "rmw_done_o": "stk_pkg::stk_rmw_done_t",
            "wbuf_free_o": "stk_pkg::stk_entry_evt_t",
            "rmw_free_o": "stk_pkg::stk_rmw_evt_t",
            "phy_wdata_o": "stk_pkg::stk_phy_wdata_t",
        },
        "reset": {
            "rmw_done_o.valid": 0,
            "wr_poison_o": 0,
            "wbuf_free_o.valid": 0,
            "rmw_free_o.valid": 0,
            "phy_wdata_o.valid": 0,
            "idle_o": 1,
        },
        "when": {
            "rmw_done_o": "rmw_done_o.valid",
            "wbuf_free_o": "wbuf_free_o.valid",
            "rmw_free_o": "rmw_free_o.valid",
            "phy_wdata_o": "phy_wdata_o.valid",
        },
    },
    "stk_qos": {
        "reset": {
            "grant_o": 0,
            "scrub_grant_o": 0,
            "charge_o": 0,
            "enq_valid_o": 0,
        },
    },
}


# ---- Netlist ports -----------------------------------------------------------

def read_ports(netlist, top):
    text = open(netlist).read()
    match = re.search(r"^\s*module\s+\\?" + re.escape(top) + r"\s*\((.*?)^\s*endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"FAIL: gate: module {top} not found in {netlist}")
    ports = []
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?\\?([\w$.\[\]]+)\s*;", re.M)
    for direction, msb, lsb, name in declaration.findall(match.group(1)):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, name, width))
    if not ports:
        sys.exit(f"FAIL: gate: no port declarations for {top} in {netlist}")
    return ports


# ---- Field positions ---------------------------------------------------------
# slang evaluates a probe module whose functions set one field of a type and
# return the lowest and highest bit set.

def field_ranges(fields, types, sources):
    if not fields:
        return {}
    lines = ["module stk_gate_probe;"]
    for index, (port, field) in enumerate(fields):
        type_name = types.get(port)
        if type_name is None:
            sys.exit(f"FAIL: gate: no type for port {port} of field {field}")
        lines += [
            f"  function automatic int bit_{index}(bit high);",
            f"    {type_name} value;",
            "    int found;",
            "    value = '0;",
            f"    value.{field} = '1;",
            "    found = -1;",
            "    for (int i = 0; i < $bits(value); i++) begin",
            "      if (value[i] && (high || found < 0)) found = i;",
            "    end",
            "    return found;",
            "  endfunction",
            f'  $info("field {index} %0d %0d", bit_{index}(1\'b0), bit_{index}(1\'b1));',
        ]
    lines.append("endmodule")
    with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as probe:
        probe.write("\n".join(lines) + "\n")
    result = subprocess.run(["slang", "-q", *sources, probe.name, "--top", "stk_gate_probe"],
                            capture_output=True, text=True)
    os.unlink(probe.name)
    output = result.stdout + result.stderr
    ranges = {}
    for index, low, high in re.findall(r"field (\d+) (-?\d+) (-?\d+)", output):
        if int(low) < 0:
            sys.exit(f"FAIL: gate: field {fields[int(index)]} not found")
        ranges[fields[int(index)]] = (int(high), int(low))
    if len(ranges) != len(fields):
        sys.exit("FAIL: gate: slang did not place every field\n" + output)
    return ranges


def expression(name, ranges):
    if "." not in name:
        return name
    port, field = name.split(".", 1)
    high, low = ranges[(port, field)]
    return f"{port}[{high}:{low}]"


# ---- Testbench -------------------------------------------------------------------

def write_testbench(top, ports, unit, ranges, seed):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    names = {name for _, name, _ in ports}
    for required in ("clk_i", "rst_ni"):
        if required not in names:
            sys.exit(f"FAIL: gate: {top} has no port {required}")
    data_inputs = [(name, width) for name, width in inputs if name not in ("clk_i", "rst_ni")]

    expected = []
    for name, value in unit.get("reset", {}).items():
        if name.split(".")[0] not in {output for output, _ in outputs}:
            sys.exit(f"FAIL: gate: expected output {name} is not a port of {top}")
        expected.append((name, expression(name, ranges), value))

    text = []
    add = text.append
    add("// Generated by dv/gate/stk_gate_tb.py")
    add("`timescale 1ns / 1ps")
    add("module stk_gate_tb;")
    add(f"  localparam int ResetCycles  = {RESET_CYCLES};")
    add(f"  localparam int IdleCycles   = {IDLE_CYCLES};")
    add(f"  localparam int RandomCycles = {RANDOM_CYCLES};")
    add("  reg clk_i = 1'b0;")
    add("  reg rst_ni = 1'b0;")
    for name, width in data_inputs:
        add(f"  reg [{width - 1}:0] {name} = '0;")
    for name, width in outputs:
        add(f"  wire [{width - 1}:0] {name};")
    add("  integer seed = " + str(seed) + ";")
    add("  integer cycle;")
    add("  integer errors = 0;")
    add("  integer unknown_bits = 0;")
    add("")
    add(f"  {top} dut (")
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    add(",\n".join(connections))
    add("  );")
    add("")
    add("  always #5 clk_i = ~clk_i;")
    add("")
    add("  task automatic randomize_inputs;")
    for name, width in data_inputs:
        words = ", ".join(["$random(seed)"] * ((width + 31) // 32))
        add(f"    {name} = {{{words}}};")
    add("  endtask")
    add("")
    add("  task automatic check(input integer idle);")
    qualified = unit.get("when", {})
    for name in qualified:
        if name not in {output for output, _ in outputs}:
            sys.exit(f"FAIL: gate: qualified output {name} is not a port of {top}")
    for name, width in outputs:
        condition = f"(^{name}) === 1'bx"
        if name in qualified:
            qualifier = expression(qualified[name], ranges)
            condition = f"({qualifier}) === 1'b1 && " + condition
            add(f"    if ((^({qualifier})) === 1'bx) begin")
            add("      errors = errors + 1;")
            add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {qualified[name]} unknown\", cycle);")
            add("    end")
        add(f"    if ({condition}) begin")
        add("      errors = errors + 1;")
        add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {name} = %h\", cycle, {name});")
        add("    end")
    for name, text_expr, value in expected:
        add(f"    if (idle && {text_expr} !== {value}) begin")
        add("      errors = errors + 1;")
        add(f"      if (errors <= 20) $display(\"gate: cycle %0d: {name} = %b, expected {value} after reset\", cycle, {text_expr});")
        add("    end")
    add("  endtask")
    add("")
    add("  initial begin")
    add("    repeat (ResetCycles) @(negedge clk_i);")
    add("    rst_ni = 1'b1;")
    add("    for (cycle = 0; cycle < IdleCycles + RandomCycles; cycle = cycle + 1) begin")
    add("      if (cycle >= IdleCycles) randomize_inputs();")
    add("      #4;")
    add("      check(cycle < IdleCycles);")
    add("      @(negedge clk_i);")
    add("    end")
    add(f'    $display("gate: {top} {len(outputs)} outputs, {sum(w for _, w in outputs)} bits, '
        f'{len(expected)} reset values, {len(unit.get("when", {}))} qualified, %0d idle and %0d random cycles after reset, %0d errors",'
        " IdleCycles, RandomCycles, errors);")
    add(f'    if (errors == 0) $display("PASS: gate {top}");')
    add(f'    else $display("FAIL: gate {top}");')
    add("    $finish;")
    add("  end")
    add("endmodule")
    return "\n".join(text) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--sources", required=True, help="file list of the unit")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if args.top not in UNITS:
        sys.exit(f"FAIL: gate: no expected reset values for {args.top} in dv/gate/stk_gate_tb.py")
    unit = UNITS[args.top]
    ports = read_ports(args.netlist, args.top)
    listed = [line.strip() for line in open(args.sources) if line.strip()]
    sources = ["rtl/common/stk_pkg.sv"] + [name for name in listed
                                         if name.endswith("_pkg.sv") and name != "rtl/common/stk_pkg.sv"]
    named = list(unit.get("reset", {})) + list(unit.get("when", {}).values())
    fields = sorted({tuple(name.split(".", 1)) for name in named if "." in name})
    ranges = field_ranges(fields, unit.get("types", {}), sources)
    with open(args.out, "w") as out:
        out.write(write_testbench(args.top, ports, unit, ranges, args.seed))


if __name__ == "__main__":
    main()
