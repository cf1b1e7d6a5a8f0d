#!/usr/bin/env python3
"""Run a unit's ASAP7 netlist in Icarus from X through reset and check its control outputs."""

import argparse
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
MACRO_MODELS = Path(__file__).resolve().parent / "gal_gate_macros.v"
MACRO_WRAPPERS = sorted((Path(__file__).resolve().parents[2] / "rtl" / "common" / "macros")
                        .glob("fake*.sv"))

PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
RESULT_LINE = re.compile(r"^(XCTRL|XDATA|DONE) (.*)$")


class GateError(Exception):
    pass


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
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                for name in names.split(","):
                    ports.append((direction, name.strip(), width))
        if inside:
            if not ports:
                raise GateError(f"{netlist}: module {unit} has no port declarations")
            return ports
    raise GateError(f"no module {unit} in {' '.join(str(netlist) for netlist in netlists)}")


def is_control(name, width):
    # handshakes, errors, interrupts and busy flags are single bits, and aborts have a bit per ring
    return width == 1 or name.endswith("_abort")


def write_testbench(path, unit, ports, reset_cycles, check_cycles):
    names = {name for _, name, _ in ports}
    for required in ("clk", "rst_n"):
        if required not in names:
            raise GateError(f"{unit} has no {required} port")
    inouts = [name for direction, name, _ in ports if direction == "inout"]
    if inouts:
        raise GateError(f"{unit} has inout ports: {', '.join(inouts)}")

    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in ("clk", "rst_n")]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    control = [(name, width) for name, width in outputs if is_control(name, width)]
    data = [(name, width) for name, width in outputs if not is_control(name, width)]
    if not control:
        raise GateError(f"{unit} has no control outputs")

    text = ["`timescale 1ns / 1ps", "", "module gal_gate_reset_tb;", ""]
    text.append("  reg clk = 1'b0;")
    text.append("  reg rst_n = 1'b0;")
    for name, width in inputs:
        text.append(f"  reg {vector(width)}{name} = {width}'d0;")
    for name, width in outputs:
        text.append(f"  wire {vector(width)}{name};")
    text.append("  integer cycle;")
    text.append("  integer data_x;")
    text.append("  integer bit_index;")
    text.append("")

    text.append(f"  {unit} u_dut (")
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    text.append(",\n".join(connections))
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
    for name, _ in control:
        text.append(f"      if (^{name} === 1'bx)")
        text.append(f"        $display(\"XCTRL {name} %0d %b\", cycle, {name});")
    text.append("    end")
    text.append("    data_x = 0;")
    for name, width in data:
        text.append(f"    for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1)")
        text.append(f"      if ({name}[bit_index] !== 1'b0 && {name}[bit_index] !== 1'b1)")
        text.append("        data_x = data_x + 1;")
    data_bits = sum(width for _, width in data)
    control_bits = sum(width for _, width in control)
    text.append(f"    $display(\"XDATA %0d {data_bits}\", data_x);")
    text.append(f"    $display(\"DONE {check_cycles} {len(control)} {control_bits}\");")
    text.append("    $finish;")
    text.append("  end")
    text.append("")
    text.append("endmodule")
    path.write_text("\n".join(text) + "\n")
    return control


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
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--netlist", required=True, type=Path, nargs="+",
                        help="netlist files, one of them holding the module named by --unit")
    parser.add_argument("--out", required=True, type=Path, help="work folder")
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
        write_testbench(testbench, args.unit, ports, args.reset_cycles, args.cycles)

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
                stuck.setdefault(fields[0], (int(fields[1]), fields[2]))
            elif kind == "XDATA":
                data_x = (int(fields[0]), int(fields[1]))
            else:
                done = tuple(int(field) for field in fields)
        if done is None or data_x is None:
            raise GateError(f"the simulation did not finish, see {sim_log}")
    except (GateError, OSError, subprocess.TimeoutExpired) as error:
        print(f"TEST gate_reset_{args.unit} FAIL ({error})")
        return 1

    cycles, outputs, bits = done
    peak_gb = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20
    for netlist in args.netlist:
        print(f"netlist {netlist}")
    print(f"compile {compile_seconds:.0f} s, simulation {sim_seconds:.0f} s, "
          f"peak memory {peak_gb:.1f} GB")
    print(f"{outputs} control outputs ({bits} bits) checked for {cycles} cycles after reset, "
          f"{data_x[0]} of {data_x[1]} data output bits not 0 or 1 at the end")
    for name, (cycle, value) in sorted(stuck.items(), key=lambda item: item[1][0]):
        print(f"{name} is {value} in cycle {cycle} after reset")
    verdict = "FAIL" if stuck else "PASS"
    print(f"TEST gate_reset_{args.unit} {verdict}")
    return 1 if stuck else 0


if __name__ == "__main__":
    sys.exit(main())
