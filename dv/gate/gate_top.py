#!/usr/bin/env python3
"""Write the gal_top of a gate-level run of the top-level testbench around gal_top's netlist."""

import argparse
import itertools
import re
import sys
from pathlib import Path

PORT_NAME = re.compile(r"(\w+)\s*,?\s*$")
TB_REFERENCE = re.compile(r"u_dut\.(\w+)")
BIT_WIRE = re.compile(r"^\s*wire \\((?:g_engine\[(\d+)\]\.u_engine\.)?(\w+))(?:\[(\d+)\])? ;",
                      re.MULTILINE)
VECTOR_WIRE = re.compile(r"^\s*wire (?:\[(\d+):(\d+)\] )?(\w+);", re.MULTILINE)
CELL_MODULE = re.compile(r"^(\s*module\s+)(\w+)", re.MULTILINE)
CELL_INSTANCE = re.compile(r"^(  )(\w+_ASAP7_75t_R)( )", re.MULTILINE)
MODULE_BLOCK = re.compile(r"^\s*module\s+(\w+).*?^\s*endmodule\b[^\n]*\n?", re.MULTILINE | re.DOTALL)


class GateError(Exception):
    pass


def split_top(rtl):
    lines = rtl.read_text().splitlines()
    end = next((i for i, line in enumerate(lines) if line.strip() == ");"), None)
    if end is None:
        raise GateError(f"{rtl}: no end of the port list")
    ports = []
    for line in lines[:end]:
        if re.match(r"^\s*(input|output)\b", line):
            match = PORT_NAME.search(line)
            if not match:
                raise GateError(f"{rtl}: unparsed port line: {line}")
            ports.append(match[1])
    return lines, end, ports


def join_bits(net, indices):
    """The escaped bit wires of one net, highest first, as packed arrays are laid out."""
    if indices == {None}:
        return [f"u_netlist.\\{net} "]
    if None in indices or indices != set(range(len(indices))):
        raise GateError(f"bits of {net} missing from the netlist")
    return [f"u_netlist.\\{net}[{index}] " for index in sorted(indices, reverse=True)]


def net_source(name, whole, bits, engines):
    """gal_top's net `name` read from the netlist, and its width there."""
    if name in whole:
        return f"u_netlist.{name}", whole[name]
    if None in bits.get(name, {}):
        parts = join_bits(name, bits[name][None])
    elif engines and set(bits.get(name, {})) == engines:
        # gal_engine is flattened into the shell, which keeps the name of its port. element e of
        # gal_top's array is engine e's
        parts = []
        for engine in sorted(engines, reverse=True):
            parts += join_bits(f"g_engine[{engine}].u_engine.{name}", bits[name][engine])
    else:
        raise GateError(f"no net {name} in the netlist")
    return "{" + ", ".join(parts) + "}", len(parts)


def spread_instances(text, copies):
    count = itertools.count()
    return CELL_INSTANCE.sub(
        lambda match: f"{match[1]}{match[2]}__{next(count) % copies}{match[3]}", text)


def replace_models(text, models):
    """The cell library text with every module that `models` defines taken out."""
    return MODULE_BLOCK.sub(lambda match: "" if match[1] in models else match[0], text)


def spread_cells(cells, replacements, units, copies, out):
    # Verilator's inlining pass counts the instances of a module once for each of them, so its
    # time grows with the square of a cell's instances (50,923 AO21x1 in the top-small
    # netlists). The instances of each cell are spread over copies of its model to cut it
    replacement_text = "\n".join(path.read_text() for path in replacements)
    models = {match[2] for match in CELL_MODULE.finditer(replacement_text)}
    library = []
    for path in [*cells, *replacements]:
        text = path.read_text()
        if path not in replacements:
            text = replace_models(text, models)
        for index in range(copies):
            library.append(CELL_MODULE.sub(lambda match: f"{match[1]}{match[2]}__{index}", text))
    (out / "cells.v").write_text("\n".join(library))
    for path in units:
        # a unit's netlist lies in results/<platform>/<unit>/<variant>/
        (out / f"{path.parents[1].name}.v").write_text(spread_instances(path.read_text(), copies))
    # each unit is verilated once on its own, so the list engines' units are verilated once for
    # both engines, and no one Verilator process holds the whole design
    (out / "units.vlt").write_text("`verilator_config\n" + "".join(
        f'hier_block -module "{path.parents[1].name}"\n' for path in units))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", type=Path, required=True, help="rtl/top/gal_top.sv")
    parser.add_argument("--netlist", type=Path, required=True, help="gal_top's own netlist")
    parser.add_argument("--testbench", type=Path, nargs="+", required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--cells", type=Path, nargs="+", required=True, help="cell models")
    parser.add_argument("--replace", type=Path, nargs="*", default=[],
                        help="cell models that stand in for the library's models of those cells")
    parser.add_argument("--units", type=Path, nargs="+", required=True,
                        help="unit netlists, each named after its unit")
    parser.add_argument("--copies", type=int, default=32, help="copies of each cell model")
    args = parser.parse_args()

    try:
        lines, end, ports = split_top(args.rtl)
        names = set()
        for source in args.testbench:
            names.update(TB_REFERENCE.findall(source.read_text()))
        declarations = []
        for name in sorted(names):
            pattern = re.compile(r"^\s*\S.*\s" + re.escape(name) + r";\s*$")
            found = [line for line in lines[end:] if pattern.match(line)]
            if len(found) != 1:
                raise GateError(f"{args.rtl}: {len(found)} declarations of {name}")
            declarations.append(found[0])

        netlist = args.netlist.read_text()
        renamed, count = re.subn(r"^module gal_top\s*\(", "module gal_top_netlist(", netlist,
                                 flags=re.MULTILINE)
        if count != 1:
            raise GateError(f"{args.netlist}: {count} modules named gal_top")
        # the flattened netlist keeps a net either whole or as one escaped name per bit, at
        # gal_top or at the port of each gal_engine
        whole = {name: int(high or 0) - int(low or 0) + 1
                 for high, low, name in VECTOR_WIRE.findall(netlist)}
        bits = {}
        for _, engine, name, index in BIT_WIRE.findall(netlist):
            engine = int(engine) if engine else None
            index = int(index) if index else None
            bits.setdefault(name, {}).setdefault(engine, set()).add(index)
        engines = {engine for nets in bits.values() for engine in nets} - {None}
        sources = {name: net_source(name, whole, bits, engines) for name in sorted(names)}
    except (GateError, OSError) as error:
        print(f"gate_top: {error}")
        return 1

    # the testbench reads these nets of gal_top by name, so they are copied out of the netlist
    text = lines[:end + 1] + [""] + declarations + [""]
    text.append("  gal_top_netlist u_netlist (")
    text.append(",\n".join(f"      .{port}({port})" for port in ports))
    text.append("  );")
    text.append("")
    text += [f"  assign {name} = {sources[name][0]};" for name in sorted(names)]
    text.append("")
    # a net whose bits the netlist has lost or reordered would be read shifted, so the widths
    # are checked against gal_top's declarations
    text += [f"  initial if ($bits({name}) != {width}) $fatal(1, \"{name}: {width} netlist bits\");"
             for name, (_, width) in sorted(sources.items())]
    text += ["", "endmodule", ""]
    cover = ["// cover points name RTL nets, so none are collected on a netlist",
             "module gal_tb_cover (", "    input logic clk,", "    input logic rst_n", ");",
             "endmodule", ""]

    args.out.mkdir(parents=True, exist_ok=True)
    try:
        spread_cells(args.cells, args.replace, args.units, args.copies, args.out)
    except OSError as error:
        print(f"gate_top: {error}")
        return 1
    (args.out / "gal_top.sv").write_text("\n".join(text))
    (args.out / "gal_top_netlist.v").write_text(spread_instances(renamed, args.copies))
    (args.out / "gal_tb_cover.sv").write_text("\n".join(cover))
    print(f"gal_top around its netlist, {len(ports)} ports, {len(names)} nets read by the testbench, "
          f"{args.copies} copies of each cell model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
