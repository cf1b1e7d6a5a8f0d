#!/usr/bin/env python3
"""Run a unit's ASAP7 netlist in Icarus from X through reset and check its control outputs."""

import argparse
import json
import os
import re
import resource
import subprocess
import sys
import time
from pathlib import Path

CELL_MODELS = (
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "empty.v",
)
REPO = Path(__file__).resolve().parents[2]
MACRO_MODELS = Path(__file__).resolve().parent / "gal_gate_macros.v"
MACRO_WRAPPERS = sorted((REPO / "rtl" / "common" / "macros").glob("fake*.sv"))

CONTROL_WORDS = {"valid", "ready", "last", "err", "error", "abort", "aborted", "done", "busy",
                 "fail", "resp"}
STATE_WORDS = {"state", "status", "phase"}
AXI_CHANNELS = ("aw", "ar", "w", "b", "r")

RULE = """\
control outputs:
  A control bit is a bit of a one-bit output, of a plain vector output whose name holds a
  control word, or of a field of a packed-struct output whose own name holds one. The struct
  layouts are those of gal_pkg as slang elaborates the unit at the given defines, and a
  netlist port whose width differs from its RTL port fails the run.

  The control words are the underscore-separated words valid, ready, last, err, error, abort,
  aborted, done, busy, fail and resp (also after an AXI channel prefix, as in bresp), and the
  state-like words state, status and phase. Every other bit is data and is only counted.
  A control bit that is X or Z in any cycle sampled after reset fails the run.
"""

PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
RESULT_LINE = re.compile(r"^(XCTRL|XDATA|DONE) (.*)$")
RANGE = re.compile(r"^\[(-?\d+):(-?\d+)\]$")


class GateError(Exception):
    pass


def is_control_name(name):
    words = CONTROL_WORDS | STATE_WORDS
    for word in name.lower().split("_"):
        if word in words:
            return True
        if any(word.startswith(channel) and word[len(channel):] in words
               for channel in AXI_CHANNELS):
            return True
    return False


def read_ports(netlists, unit):
    header = re.compile(r"^\s*module\s+" + re.escape(unit) + r"\s*\(")
    for netlist in netlists:
        ports = []
        inside = False
        with open(netlist, errors="replace") as text:
            for line in text:
                if not inside:
                    inside = bool(header.match(line))
                    continue
                if line.strip().startswith("endmodule"):
                    break
                match = PORT_DECL.match(line)
                if not match:
                    continue
                direction, msb, lsb, names = match.groups()
                for name in names.split(","):
                    ports.append((direction, name.strip(), msb, lsb))
        if inside:
            if not ports:
                raise GateError(f"{netlist}: module {unit} has no port declarations")
            return ports
    raise GateError(f"no module {unit} in {' '.join(str(netlist) for netlist in netlists)}")


def walk(node, found):
    if isinstance(node, dict):
        kind = node.get("kind", "")
        if "addr" in node and (kind == "TypeAlias" or kind.endswith("Type")):
            found["alias"].setdefault(str(node["addr"]), node)
        if node.get("kind") == "Instance" and node.get("name") == found["unit"]:
            found["instance"] = node
        for value in node.values():
            walk(value, found)
    elif isinstance(node, list):
        for value in node:
            walk(value, found)


class TypeReader:
    def __init__(self, aliases):
        self.aliases = aliases

    def resolve(self, node):
        # a named type is written as "<address> <name>"
        while True:
            if isinstance(node, str):
                address, _, name = node.partition(" ")
                if address not in self.aliases:
                    raise GateError(f"slang gave no definition of type {name}")
                node = self.aliases[address]
            elif node.get("kind") == "TypeAlias":
                node = node["target"]
            else:
                return node

    def width(self, node):
        node = self.resolve(node)
        kind = node.get("kind")
        if kind == "ScalarType":
            return 1
        if kind == "PackedArrayType":
            high, low = self.bounds(node)
            return (abs(high - low) + 1) * self.width(node["elementType"])
        if kind == "PackedStructType":
            return sum(self.width(member["type"]) for member in node["members"])
        if kind == "EnumType":
            return self.width(node["baseType"])
        if kind == "PredefinedIntegerType":
            return {"int": 32, "integer": 32, "shortint": 16, "longint": 64,
                    "byte": 8}[node["name"]]
        raise GateError(f"unsupported port type {kind} ({node.get('name')})")

    def bounds(self, node):
        match = RANGE.match(node.get("range", ""))
        if not match:
            raise GateError(f"unparsed range {node.get('range')!r}")
        return int(match[1]), int(match[2])

    def has_struct(self, node):
        node = self.resolve(node)
        if node.get("kind") == "PackedStructType":
            return True
        if node.get("kind") == "PackedArrayType":
            return self.has_struct(node["elementType"])
        return False

    def fields(self, node, path, field, offset):
        # (path, field name, lowest bit, width) of each leaf, bit 0 being the port's bit 0
        node = self.resolve(node)
        kind = node.get("kind")
        if kind == "PackedStructType":
            leaves = []
            for member in node["members"]:
                leaves += self.fields(member["type"], f"{path}.{member['name']}",
                                      member["name"], offset + member["bitOffset"])
            return leaves
        if kind == "PackedArrayType" and self.has_struct(node["elementType"]):
            high, low = self.bounds(node)
            element = self.width(node["elementType"])
            leaves = []
            for index in range(min(high, low), max(high, low) + 1):
                position = index - low if high >= low else low - index
                leaves += self.fields(node["elementType"], f"{path}[{index}]", field,
                                      offset + position * element)
            return leaves
        return [(path, field, offset, self.width(node))]


def read_layouts(unit, rtl_list, defines, work, timeout):
    ast = work / "ports.json"
    command = ["slang", "--top", unit, "-F", str(rtl_list), "--ast-json", str(ast),
               "--ast-json-detailed-types", "-q"]
    for define in defines:
        command += ["-D", define]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            timeout=timeout)
    if result.returncode:
        raise GateError(f"slang exited {result.returncode}:\n{result.stdout[-2000:]}")
    found = {"unit": unit, "alias": {}, "instance": None}
    walk(json.loads(ast.read_text()), found)
    if found["instance"] is None:
        raise GateError(f"slang gave no instance of {unit}")
    reader = TypeReader(found["alias"])
    layouts = {}
    for member in found["instance"]["body"]["members"]:
        if member.get("kind") != "Port":
            continue
        name = member["name"]
        width = reader.width(member["type"])
        if reader.has_struct(member["type"]):
            leaves = reader.fields(member["type"], name, None, 0)
        else:
            leaves = [(name, None, 0, width)]
        layouts[name] = (width, leaves)
    return layouts


def classify(ports, layouts):
    # (port, label, lowest netlist bit, highest netlist bit) of each control and data slice
    control = []
    data = []
    for direction, name, msb, lsb in ports:
        if direction != "output":
            continue
        if msb is None:
            msb = lsb = 0
        msb, lsb = int(msb), int(lsb)
        width = abs(msb - lsb) + 1
        if name not in layouts:
            raise GateError(f"output {name} of the netlist is not a port of the RTL")
        rtl_width, leaves = layouts[name]
        if rtl_width != width:
            raise GateError(f"output {name} is {width} bits in the netlist and {rtl_width} in "
                            "the RTL at these defines (name the netlist's build)")
        for path, field, low, size in leaves:
            if msb >= lsb:
                first, last = lsb + low, lsb + low + size - 1
            else:
                first, last = lsb - low - size + 1, lsb - low
            if field is None:
                chosen = width == 1 or is_control_name(name)
            else:
                chosen = is_control_name(field)
            (control if chosen else data).append((name, path, first, last))
    return control, data


def write_testbench(path, unit, ports, control, data, reset_cycles, check_cycles):
    names = {name for _, name, _, _ in ports}
    for required in ("clk", "rst_n"):
        if required not in names:
            raise GateError(f"{unit} has no {required} port")
    inouts = [name for direction, name, _, _ in ports if direction == "inout"]
    if inouts:
        raise GateError(f"{unit} has inout ports: {', '.join(inouts)}")
    if not control:
        raise GateError(f"{unit} has no control outputs")

    scalars = {name for _, name, msb, _ in ports if msb is None}

    def vector(msb, lsb):
        return "" if msb is None else f"[{msb}:{lsb}] "

    def part(name, first, last):
        return name if name in scalars else f"{name}[{max(first, last)}:{min(first, last)}]"

    text = ["`timescale 1ns / 1ps", "", "module gal_gate_reset_tb;", ""]
    text.append("  reg clk = 1'b0;")
    text.append("  reg rst_n = 1'b0;")
    for direction, name, msb, lsb in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            text.append(f"  reg {vector(msb, lsb)}{name} = '0;")
    for direction, name, msb, lsb in ports:
        if direction == "output":
            text.append(f"  wire {vector(msb, lsb)}{name};")
    text.append("  integer cycle;")
    text.append("  integer data_x;")
    text.append("  integer bit_index;")
    text.append("")

    text.append(f"  {unit} u_dut (")
    text.append(",\n".join(f"      .{name}({name})" for _, name, _, _ in ports))
    text.append("  );")
    text.append("")
    text.append("  always #1 clk = ~clk;")
    text.append("")

    text.append("  initial begin")
    text.append(f"    repeat ({reset_cycles}) @(posedge clk);")
    text.append("    @(negedge clk);")
    text.append("    rst_n = 1'b1;")
    text.append(f"    for (cycle = 1; cycle <= {check_cycles}; cycle = cycle + 1) begin")
    text.append("      @(negedge clk);")
    for name, label, first, last in control:
        slice_text = part(name, first, last)
        bits = f"{max(first, last)}:{min(first, last)}"
        text.append(f"      if (^{slice_text} === 1'bx)")
        text.append(f"        $display(\"XCTRL {label} {bits} %0d %b\", cycle, {slice_text});")
    text.append("    end")
    text.append("    data_x = 0;")
    for name, _, first, last in data:
        if name in scalars:
            text.append(f"    if ({name} !== 1'b0 && {name} !== 1'b1)")
            text.append("      data_x = data_x + 1;")
            continue
        text.append(f"    for (bit_index = {min(first, last)}; bit_index <= {max(first, last)}; "
                    "bit_index = bit_index + 1)")
        text.append(f"      if ({name}[bit_index] !== 1'b0 && {name}[bit_index] !== 1'b1)")
        text.append("        data_x = data_x + 1;")
    data_bits = sum(abs(last - first) + 1 for _, _, first, last in data)
    control_bits = sum(abs(last - first) + 1 for _, _, first, last in control)
    outputs = len({name for name, _, _, _ in control})
    text.append(f"    $display(\"XDATA %0d {data_bits}\", data_x);")
    text.append(f"    $display(\"DONE {check_cycles} {outputs} {len(control)} {control_bits}\");")
    text.append("    $finish;")
    text.append("  end")
    text.append("")
    text.append("endmodule")
    path.write_text("\n".join(text) + "\n")


def run(command, log, timeout, memory_gb):
    def limit():
        if memory_gb:
            size = int(memory_gb * 2**30)
            resource.setrlimit(resource.RLIMIT_AS, (size, size))

    start = time.monotonic()
    with open(log, "w") as out:
        result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=timeout,
                                preexec_fn=limit)
    seconds = time.monotonic() - start
    if result.returncode:
        tail = Path(log).read_text(errors="replace").splitlines()[-20:]
        raise GateError(f"{command[0]} exited {result.returncode} after {seconds:.0f} s, "
                        f"see {log}\n" + "\n".join(tail))
    return seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__, epilog=RULE,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--netlist", required=True, type=Path, nargs="+",
                        help="netlist files, one of them holding the module named by --unit")
    parser.add_argument("--out", required=True, type=Path, help="work folder")
    parser.add_argument("--rtl", type=Path, default=REPO / "rtl" / "gal.f",
                        help="file list of the RTL that the port types are read from")
    parser.add_argument("--define", action="append", default=[],
                        help="a define of the netlist's build of gal_pkg (GAL_LIST_MAX=2)")
    parser.add_argument("--cells", type=Path,
                        default=Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
                        / "platforms/asap7/verilog/stdcell")
    parser.add_argument("--reset-cycles", type=int, default=4)
    parser.add_argument("--cycles", type=int, default=64, help="cycles checked after reset")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each tool")
    parser.add_argument("--memory", type=float, default=0.0,
                        help="address-space limit of each tool in GiB, 0 for none")
    args = parser.parse_args()

    try:
        for netlist in args.netlist:
            if not netlist.is_file():
                raise GateError(f"missing netlist {netlist}")
        models = [args.cells / name for name in CELL_MODELS]
        if not MACRO_WRAPPERS:
            raise GateError("no macro wrappers in rtl/common/macros")
        for model in models + [MACRO_MODELS]:
            if not model.is_file():
                raise GateError(f"missing cell model {model}")

        args.out.mkdir(parents=True, exist_ok=True)
        testbench = args.out / "gal_gate_reset_tb.v"
        ports = read_ports(args.netlist, args.unit)
        layouts = read_layouts(args.unit, args.rtl, args.define, args.out, args.timeout)
        control, data = classify(ports, layouts)
        write_testbench(testbench, args.unit, ports, control, data, args.reset_cycles,
                        args.cycles)

        image = args.out / "gate.vvp"
        sources = models + [MACRO_MODELS] + MACRO_WRAPPERS + args.netlist + [testbench]
        compile_seconds = run(["iverilog", "-g2012", "-o", str(image), "-s", "gal_gate_reset_tb"]
                              + [str(source) for source in sources], args.out / "iverilog.txt",
                              args.timeout, args.memory)
        sim_log = args.out / "vvp.txt"
        sim_seconds = run(["vvp", "-n", str(image)], sim_log, args.timeout, args.memory)

        stuck = {}
        done = None
        data_x = None
        for line in sim_log.read_text(errors="replace").splitlines():
            match = RESULT_LINE.match(line.strip())
            if not match:
                continue
            kind, fields = match[1], match[2].split()
            if kind == "XCTRL":
                stuck.setdefault((fields[0], fields[1]), (int(fields[2]), fields[3]))
            elif kind == "XDATA":
                data_x = (int(fields[0]), int(fields[1]))
            else:
                done = tuple(int(field) for field in fields)
        if done is None or data_x is None:
            raise GateError(f"the simulation did not finish, see {sim_log}")
    except (GateError, OSError, subprocess.TimeoutExpired, json.JSONDecodeError) as error:
        print(f"TEST gate_reset_{args.unit} FAIL ({error})")
        return 1

    cycles, outputs, slices, bits = done
    peak_gb = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20
    for netlist in args.netlist:
        print(f"netlist {netlist}")
    print(f"compile {compile_seconds:.0f} s, simulation {sim_seconds:.0f} s "
          f"({cycles + args.reset_cycles} cycles), peak memory {peak_gb:.1f} GB")
    print(f"{slices} control fields of {outputs} outputs ({bits} bits) checked for {cycles} "
          f"cycles after reset, {data_x[0]} of {data_x[1]} data output bits not 0 or 1 at the end")
    for (label, bit_range), (cycle, value) in sorted(stuck.items(), key=lambda item: item[1][0]):
        print(f"{label} (port bits {bit_range}) is {value} in cycle {cycle} after reset")
    verdict = "FAIL" if stuck else "PASS"
    print(f"TEST gate_reset_{args.unit} {verdict}")
    return 1 if stuck else 0


if __name__ == "__main__":
    sys.exit(main())
