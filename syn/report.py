#!/usr/bin/env python3
"""Storage per slot of a make synth run."""

import argparse
import re
import sys
from pathlib import Path

SLOTS = 2048
BITS_PER_SLOT_LIMIT = 360
HIT_PATH_BUDGET = 56000
HIT_PREFIX = "ath_hit_"
TOP = "ath_rsu"
RTL_LIST = Path("rtl/ath_rsu.f")
FLOW_CONFIG = Path("syn/config.mk")

# ASAP7 sequential cells: DFF*, SDF* and ASYNC_DFF* are flip-flops, DHL* and DLL* latches.
# We count one bit per flip-flop cell, so the multi-bit cells of the clustering option
# (DFFHQNV2X and the like) are refused rather than miscounted.
FLOP_PATTERN = re.compile(r"^(ASYNC_)?(DFF|SDF)")
MULTIBIT_PATTERN = re.compile(r"^DFFHQN(H\d)?V\dX")
LATCH_PATTERN = re.compile(r"^(DHL|DLL)")
MACRO_PATTERN = re.compile(r"^fake(?:ram\d*|regfile)_(\d+)x(\d+)$")
STANDARD_CELL = re.compile(r"_ASAP7_75t_[A-Z]+$")

# The FP16 build's store banks hold the binary16 floats in this macro, which no unit of the FP32
# build uses, so its presence tells the two builds apart
FP16_STORE_MACRO = "fakeram_256x128"

# "count area name" rows of yosys stat, where area is "-" when unknown. Any other line of a
# section must be a legend, wire, port, memory or chip area line, so that a row in a format we
# do not read stops the report instead of dropping its cells.
STAT_ROW = re.compile(r"^\s+(\d+)\s+(?:-|[0-9.eE+-]+) (\s*)(\S+)$")
STAT_OTHER = re.compile(r"^\s*$|^\s*[+|]|^\s+(?:\d+|-)\s+- (?:public )?(?:wire|port|memory) bits$"
                        r"|^\s+(?:\d+|-)\s+- (?:public wires|memories|processes)$"
                        r"|^\s+Chip area for (?:top )?module '.+': [0-9.]+$"
                        r"|^\s+of which used for sequential elements: ")

# Registers of the register file that serve the hit path, found by name in the netlist. The flow
# names each flip-flop after the net it drives, with the bit index and the cell type after it
# (u_regs.hit_flush_r$_SDFF_PN0_), and a register that drives an output port of its module takes
# the port's name. Each entry gives the names below the register file's instance and the width.
REGS_INSTANCE = "u_regs"
REGS_HIT_REGISTERS = (
    ("HIT_THRESHOLD", ("hit_threshold_r", "o_hit_threshold"), 8),
    ("HIT_TIMEOUT", ("hit_timeout_r", "o_hit_timeout"), 16),
    ("hit-flush state", ("hit_flush_r",), 1),
    ("hit counters", ("u_counters.hit_cnt_r",), 10 * 32),
)

# Module and instance statements of a netlist written by yosys. A cell with parameters names its
# instance on the line that closes the parameter list.
NETLIST_NAME = r"(\\\S+|[A-Za-z_][\w$]*)"
NETLIST_MODULE = re.compile(rf"^module\s+{NETLIST_NAME}\s*\(")
NETLIST_INSTANCE = re.compile(rf"^\s*{NETLIST_NAME}\s+{NETLIST_NAME}\s*\($")
NETLIST_PARAMETERS = re.compile(rf"^\s*{NETLIST_NAME}\s+#\($")
NETLIST_PARAMETERS_END = re.compile(rf"^\s*\)\s+{NETLIST_NAME}\s*\($")
NETLIST_KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing file {path}")
    return path.read_text()


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            name = header.group(1).lstrip("\\")
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def parse_counts(lines, section):
    """Cell and submodule counts of one stat table, keyed by type name."""
    cells = {}
    submodules = {}
    cells_total = None
    group = None
    for line in lines:
        row = STAT_ROW.match(line)
        if not row:
            if not STAT_OTHER.match(line):
                raise ReportError(f"synth_stat.txt: unread line in {section}: {line.strip()}")
            continue
        count, indent, name = int(row.group(1)), row.group(2), row.group(3)
        if not indent:
            group = name
            if name == "cells" and cells_total is None:
                cells_total = count
        elif group == "cells":
            cells[name.lstrip("\\")] = count
        elif group == "submodules":
            submodules[name.lstrip("\\")] = count
    if cells_total is not None and cells_total != sum(cells.values()):
        raise ReportError(f"synth_stat.txt: {section} lists {sum(cells.values()):,} cells by type,"
                          f" its total is {cells_total:,}")
    return cells, submodules


def module_totals(name, modules, cache):
    """Cell counts of a module including its submodules."""
    if name in cache:
        return cache[name]
    if name not in modules:
        raise ReportError(f"synth_stat.txt: no section for module {name}")
    cells, submodules = modules[name]
    totals = dict(cells)
    for sub, count in submodules.items():
        for cell, sub_count in module_totals(sub, modules, cache).items():
            totals[cell] = totals.get(cell, 0) + count * sub_count
    cache[name] = totals
    return totals


def count_matching(cells, pattern):
    return sum(count for cell, count in cells.items() if pattern.match(cell))


def parse_synth_stat(path, top):
    sections = split_sections(read_text(path))
    hierarchy = sections.pop("design hierarchy", None)
    modules = {name: parse_counts(lines, name) for name, lines in sections.items()}
    if top not in modules:
        raise ReportError(f"{path.name}: no section for top module {top}")

    cache = {}
    totals = module_totals(top, modules, cache)
    if not totals:
        raise ReportError(f"{path.name}: no cells counted for {top}")

    # The hierarchy section repeats the block totals, so a parse slip shows up as a mismatch
    if hierarchy is None and modules[top][1]:
        raise ReportError(f"{path.name}: no design hierarchy section to check the module sums")
    if hierarchy is not None:
        listed, _ = parse_counts(hierarchy, "design hierarchy")
        if listed != totals:
            raise ReportError(f"{path.name}: module sums disagree with the design hierarchy totals")

    # Units are grouped by their instance under the top, because the flow flattens small
    # modules into their parent and a flattened unit shows up only through its children.
    # A unit belongs to the hit path when its own module is one of the ath_hit_ modules.
    units = {}
    for sub, count in sorted(modules[top][1].items()):
        module, _, path = sub.partition("$")
        parts = path.split(".")
        unit = parts[1] if len(parts) > 1 and parts[0] == top else sub
        entry = units.setdefault(unit, {"cells": {}, "modules": set()})
        entry["modules"].add(module)
        for cell, cell_count in module_totals(sub, modules, cache).items():
            entry["cells"][cell] = entry["cells"].get(cell, 0) + count * cell_count
    units[f"{top} top level"] = {"cells": dict(modules[top][0]), "modules": {top}}
    return totals, units


def storage(cells):
    """Macro bits, flip-flops and latches of a cell count."""
    macro_bits = 0
    for cell, count in cells.items():
        shape = MACRO_PATTERN.match(cell)
        if shape:
            macro_bits += count * int(shape.group(1)) * int(shape.group(2))
    return macro_bits + count_matching(cells, FLOP_PATTERN) + count_matching(cells, LATCH_PATTERN)


def parse_netlist(path):
    """Cell and submodule instances of every module, as (type, instance name) pairs."""
    modules = {}
    cells = None
    parameterized = None
    for line in read_text(path).splitlines():
        found = NETLIST_MODULE.match(line)
        if found:
            cells = modules.setdefault(found.group(1).lstrip("\\"), [])
            continue
        if line.startswith("endmodule"):
            cells = None
            continue
        if cells is None:
            continue
        found = NETLIST_PARAMETERS.match(line)
        if found and found.group(1) not in NETLIST_KEYWORDS:
            parameterized = found.group(1)
            continue
        found = NETLIST_PARAMETERS_END.match(line)
        if found and parameterized is not None:
            cells.append((parameterized.lstrip("\\"), found.group(1).lstrip("\\")))
            parameterized = None
            continue
        found = NETLIST_INSTANCE.match(line)
        if found and found.group(1) not in NETLIST_KEYWORDS:
            cells.append((found.group(1).lstrip("\\"), found.group(2).lstrip("\\")))
    return modules


def netlist_flops(path, top):
    """Hierarchical name and unit of every flip-flop of the netlist.

    The unit is the first part of the instance under the top that holds the flip-flop, as in
    parse_synth_stat, or the top level for a flip-flop of the top module itself.
    """
    modules = parse_netlist(path)
    if top not in modules:
        raise ReportError(f"{path.name}: no module {top}")
    flops = []

    def walk(module, prefix, unit):
        for cell, name in modules[module]:
            if cell in modules:
                walk(cell, f"{prefix}{name}.", unit or name.split(".")[0])
            elif FLOP_PATTERN.match(cell):
                flops.append((f"{prefix}{name}", unit or f"{top} top level"))

    walk(top, "", None)
    if not flops:
        raise ReportError(f"{path.name}: no flip-flops under {top}")
    return flops


def register_name(flop):
    """Register of a flip-flop name, without the cell type and the bit index."""
    return re.sub(r"\[\d+\]$", "", flop.split("$", 1)[0])


def regs_hit_flops(flops, units):
    """Flip-flops of the register file's hit registers, per unit, with a check of each width.

    Every unit's flip-flops in the netlist must match synth_stat.txt, so the two come from the
    same run and the walk saw the whole block.
    """
    in_netlist = {}
    for _, unit in flops:
        in_netlist[unit] = in_netlist.get(unit, 0) + 1
    for name, unit in units.items():
        listed = count_matching(unit["cells"], FLOP_PATTERN)
        if in_netlist.get(name, 0) != listed:
            raise ReportError(f"netlist has {in_netlist.get(name, 0):,} flip-flops in {name},"
                              f" synth_stat.txt {listed:,}")
    stray = sorted(set(in_netlist) - set(units))
    if stray:
        raise ReportError(f"netlist has flip-flops in units synth_stat.txt does not list:"
                          f" {', '.join(stray)}")

    per_unit = {}
    for label, names, width in REGS_HIT_REGISTERS:
        wanted = {f"{REGS_INSTANCE}.{name}" for name in names}
        found = [unit for flop, unit in flops if register_name(flop) in wanted]
        if len(found) != width:
            raise ReportError(f"netlist has {len(found)} flip-flops named"
                              f" {' or '.join(sorted(wanted))} for {label}, expected {width}")
        for unit in found:
            per_unit[unit] = per_unit.get(unit, 0) + 1
    return per_unit


def configured_macros(config):
    """Macros whose LEF and Liberty files the flow configuration loads, in either build."""
    names = set()
    for line in read_text(config).splitlines():
        found = re.match(r"^MACROS\s*\+?=(.*)$", line)
        if found:
            names.update(found.group(1).split())
    if not names:
        raise ReportError(f"{config}: no MACROS")
    return names


def hit_modules(file_list):
    """Modules of the hit path, one per ath_hit_ file of the RTL file list."""
    names = [Path(line.strip()).stem for line in read_text(file_list).splitlines()]
    return sorted(name for name in names if name.startswith(HIT_PREFIX))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="flow reports folder of the run")
    parser.add_argument("--netlist", type=Path, required=True,
                        help="synthesized netlist of the same run (1_2_yosys.v)")
    parser.add_argument("--payload-fp16", action="store_true",
                        help="the run is the FP16 build, which must meet the storage limit")
    args = parser.parse_args()
    build = "FP16" if args.payload_fp16 else "FP32"

    try:
        totals, units = parse_synth_stat(args.reports / "synth_stat.txt", TOP)
        expected_hit = hit_modules(RTL_LIST)
        known_macros = configured_macros(FLOW_CONFIG)
        regs_hit = regs_hit_flops(netlist_flops(args.netlist, TOP), units)
    except (ReportError, OSError) as error:
        print(f"synth report: {error}")
        return 1

    # Cells yosys left unmapped (names such as $_DFF_P_) would escape the counts
    unmapped = sorted(cell for cell in totals if cell.startswith("$"))
    if unmapped:
        print(f"synth report: unmapped cells in synth_stat.txt: {', '.join(unmapped)}")
        return 1
    # A macro outside the configuration, or under a name whose size we cannot read, would
    # count as no storage at all
    unknown = sorted(cell for cell in totals if not STANDARD_CELL.search(cell)
                     and not (cell in known_macros and MACRO_PATTERN.match(cell)))
    if unknown:
        print(f"synth report: cells that are neither ASAP7 standard cells nor macros of"
              f" {FLOW_CONFIG}: {', '.join(unknown)}")
        return 1
    multibit = sorted(cell for cell in totals if MULTIBIT_PATTERN.match(cell))
    if multibit:
        print(f"synth report: multi-bit flip-flops are not counted: {', '.join(multibit)}")
        return 1

    # Macros by type
    macros = []
    for cell, count in sorted(totals.items()):
        shape = MACRO_PATTERN.match(cell)
        if shape:
            words, width = int(shape.group(1)), int(shape.group(2))
            macros.append((cell, count, words * width))
    if not macros:
        print("synth report: no fakeram macros in synth_stat.txt")
        return 1
    if args.payload_fp16 != (FP16_STORE_MACRO in totals):
        print(f"synth report: {FP16_STORE_MACRO} is {'missing' if args.payload_fp16 else 'present'},"
              f" so the netlist is not the {build} build that was asked for")
        return 1

    flops = count_matching(totals, FLOP_PATTERN)
    latches = count_matching(totals, LATCH_PATTERN)
    macro_bits = sum(count * bits for _, count, bits in macros)
    storage_bits = macro_bits + flops + latches
    bits_per_slot = storage_bits / SLOTS

    print(f"{'Build':<28}{build:>10}")
    print(f"{'Flip-flops':<28}{flops:>10,}")
    print(f"{'Latches':<28}{latches:>10,}")
    print()
    print(f"{'Macro':<28}{'Count':>10}{'Bits each':>12}{'Bits':>12}")
    for cell, count, bits in macros:
        print(f"{cell:<28}{count:>10}{bits:>12,}{count * bits:>12,}")
    print(f"{'All macros':<28}{sum(c for _, c, _ in macros):>10}{'':>12}{macro_bits:>12,}")
    print()
    # A hit unit flattened into the top would be counted in the ray path
    hit_units = {name: unit for name, unit in units.items()
                 if any(module.startswith(HIT_PREFIX) for module in unit["modules"])}
    found_hit = sorted({module for unit in hit_units.values() for module in unit["modules"]
                        if module.startswith(HIT_PREFIX)})
    missing = sorted(set(expected_hit) - set(found_hit))
    if not expected_hit:
        print(f"synth report: {RTL_LIST} lists no {HIT_PREFIX} module, so the hit path"
              " cannot be counted")
        return 1
    if missing:
        print(f"synth report: hit path modules not kept as units: {', '.join(missing)}")
        return 1

    # The register file's hit registers move from their unit's row to a row of their own
    print(f"{'Unit':<28}{'Flip-flops':>10}{'Storage bits':>14}  Path")
    for name, unit in units.items():
        path = "hit" if name in hit_units else "ray"
        moved = 0 if name in hit_units else regs_hit.get(name, 0)
        print(f"{name:<28}{count_matching(unit['cells'], FLOP_PATTERN) - moved:>10,}"
              f"{storage(unit['cells']) - moved:>14,}  {path}")
        if moved:
            label = f"  {REGS_INSTANCE} hit registers"
            print(f"{label:<28}{moved:>10,}{moved:>14,}  hit")
    print()

    hit_bits = sum(storage(unit["cells"]) for unit in hit_units.values())
    hit_bits += sum(count for name, count in regs_hit.items() if name not in hit_units)
    ray_bits = storage_bits - hit_bits
    print(f"{'Storage bits':<28}{storage_bits:>10,}")
    print(f"{'Bits per slot':<28}{bits_per_slot:>10.1f}  (limit {BITS_PER_SLOT_LIMIT}, {SLOTS} slots)")
    print(f"{'  ray path':<28}{ray_bits / SLOTS:>10.1f}  ({ray_bits:,} bits)")
    print(f"{'  hit path':<28}{hit_bits / SLOTS:>10.1f}  ({hit_bits:,} bits,"
          f" budget {HIT_PATH_BUDGET:,})")

    status = 0
    if hit_bits > HIT_PATH_BUDGET:
        print(f"synth report: FAIL, the hit path holds {hit_bits:,} bits,"
              f" above its budget of {HIT_PATH_BUDGET:,}")
        status = 1
    else:
        print(f"synth report: the hit path holds {hit_bits:,} bits,"
              f" within its budget of {HIT_PATH_BUDGET:,}")
    if bits_per_slot > BITS_PER_SLOT_LIMIT:
        print(f"synth report: FAIL, {bits_per_slot:.1f} bits per slot is"
              f" {bits_per_slot - BITS_PER_SLOT_LIMIT:.1f} above the specification's limit"
              f" of {BITS_PER_SLOT_LIMIT} (ray path {ray_bits / SLOTS:.1f},"
              f" hit path {hit_bits / SLOTS:.1f}).")
        if not args.payload_fp16:
            print("synth report: this is a known miss of the block, listed in the README")
        status = 1
    else:
        print(f"synth report: {bits_per_slot:.1f} bits per slot, within the specification's limit"
              f" of {BITS_PER_SLOT_LIMIT}")
    return status


if __name__ == "__main__":
    sys.exit(main())
