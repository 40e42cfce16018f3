#!/usr/bin/env python3
"""Build the assembled two-slice netlist from the glue netlist and the routed units."""
import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^(\s*)(\S+)(\s+)(\\\S+ |\S+)(\s*\()")
BOX = re.compile(r"^(gsc_\w+?)(?:__[0-9a-f]+)?$")
SLICE = re.compile(r"g_slice\[(\d+)\]")
PORT = re.compile(r"^\s*(input|output|inout)\s+(\[(\d+):(\d+)\]\s+)?(\S+);")


def unit_of(module, instance):
    """The unit name of a unit instance in the glue netlist, or None."""
    match = BOX.match(module)
    if not match:
        return None
    slices = SLICE.findall(instance)
    if slices and slices[-1] != "0":
        return f"{match.group(1)}_s{slices[-1]}"
    return match.group(1)


def split_modules(lines):
    """Yield (module name or None, lines) blocks of a netlist."""
    name, block = None, []
    for line in lines:
        match = MODULE.match(line)
        if match:
            if block:
                yield name, block
            name, block = match.group(1), []
        block.append(line)
        if line.startswith("endmodule"):
            yield name, block
            name, block = None, []
    if block:
        yield name, block


def write_glue(glue, top, units, out):
    """Write the glue with each unit instance named and typed as its unit."""
    modules = {unit.removesuffix("_s1") for unit in units}
    found = {}
    text = []
    for name, block in split_modules(glue.read_text().splitlines(keepends=True)):
        if name in modules:
            continue
        if name != top:
            text += block
            continue
        for line in block:
            match = INSTANCE.match(line)
            unit = unit_of(match.group(2), match.group(4)) if match else None
            base = BOX.match(match.group(2)).group(1) if unit else None
            if unit is None or base not in modules:
                text.append(line)
                continue
            if unit not in units:
                raise ValueError(f"{glue}: instance {match.group(4).strip()} is no listed unit ({unit})")
            if unit in found:
                raise ValueError(f"{glue}: unit {unit} placed twice")
            found[unit] = match.group(4).strip()
            text.append(match.expand(r"\g<1>" + unit + r"\g<3>" + unit + r" \g<5>") + line[match.end():])
    missing = sorted(set(units) - set(found))
    if missing:
        raise ValueError(f"{glue}: no instance of {' '.join(missing)}")
    out.write_text("".join(text))
    return found


def top_ports(lines, top):
    """Direction, name and bits of the ports of module top."""
    ports, inside = [], False
    for line in lines:
        match = MODULE.match(line)
        if match:
            inside = match.group(1) == top
            continue
        match = PORT.match(line) if inside else None
        if match:
            msb, lsb = match.group(3), match.group(4)
            bits = [match.group(5)] if msb is None else [
                f"{match.group(5)}[{bit}]" for bit in range(int(lsb), int(msb) + 1)]
            ports.append((match.group(1), bits))
        elif inside and line.startswith(("endmodule", " wire")):
            break
    return ports


def write_lef(ports, out):
    """Pin-only LEF views of the units, for buffering the glue between them."""
    text = ['VERSION 5.8 ;', 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;']
    for unit, unit_ports in ports.items():
        text += [f"MACRO {unit}", "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", "  SIZE 1 BY 1 ;"]
        for direction, bits in unit_ports:
            for bit in bits:
                text += [f"  PIN {bit}", f"    DIRECTION {direction.upper()} ;", "    USE SIGNAL ;",
                         "    PORT", "      LAYER M4 ;", "        RECT 0 0 0.024 0.024 ;", "    END",
                         f"  END {bit}"]
        text.append(f"END {unit}")
    text.append("END LIBRARY")
    out.write_text("\n".join(text) + "\n")


def write_unit(unit, netlist, out):
    """Copy a routed netlist with its modules renamed after the unit."""
    lines = netlist.read_text().splitlines(keepends=True)
    names = [MODULE.match(line).group(1) for line in lines if MODULE.match(line)]
    top = unit.removesuffix("_s1")
    if top not in names:
        raise ValueError(f"{netlist}: no module {top}")
    rename = {name: unit if name == top else f"{unit}__{name}" for name in names}
    text = []
    for line in lines:
        match = MODULE.match(line) or INSTANCE.match(line)
        if match and match.re is MODULE:
            line = line.replace(match.group(1), rename[match.group(1)], 1)
        elif match and match.group(2) in rename:
            line = match.group(1) + rename[match.group(2)] + line[match.start(3):]
        text.append(line)
    out.write_text("".join(text))
    return top_ports(lines, top)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--glue", type=Path, required=True, help="glue netlist with the units as boxes")
    parser.add_argument("--top", required=True)
    parser.add_argument("--pnr", type=Path, required=True, help="folder of the unit layouts")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    try:
        instances = write_glue(args.glue, args.top, args.units, args.out / "glue.v")
        rows, ports = [], {}
        for unit in args.units:
            results = args.pnr / unit / "flow" / "results" / "asap7" / unit / "base"
            netlist, spef = results / "6_final.v", results / "6_final.spef"
            for path in (netlist, spef):
                if not path.is_file():
                    raise ValueError(f"missing {path}")
            ports[unit] = write_unit(unit, netlist, args.out / f"{unit}.v")
            rows.append(f"{unit} {args.out / f'{unit}.v'} {spef}\n")
    except ValueError as error:
        print(f"assembly_netlist: FAIL: {error}", file=sys.stderr)
        return 1
    (args.out / "units.txt").write_text("".join(rows))
    write_lef(ports, args.out / "units.lef")
    for unit in args.units:
        print(f"{unit}: {instances[unit]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
