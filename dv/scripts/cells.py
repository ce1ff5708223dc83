#!/usr/bin/env python3
"""Expected keys and stable order for a directed ray vector file.

Reads NAME.vec and writes NAME.expected beside it: one line per ray in sorted
order with the ray's index in the file, its 35-bit key in hex and its NaN flag.

A vector file holds comment lines (starting with #), context lines, treelet
entry lines, box lines and ray lines:

    context N exp E base X Y Z [key origin [B] | key direction B | key treelet [B]]
    treelet I owner C low X Y Z high X Y Z [disabled]
    box I owner C min X Y Z max X Y Z
    ray N ox oy oz dx dy dz tmin tmax

A context line gives the grid of context N (CTX_EXP and CTX_BASE_X, _Y, _Z) and,
optionally, its key mode (CTX_KEY). Without a key clause the context sorts by
origin. With "key direction B" it sorts by direction keys with DIR_BITS B from 1
to 5, and "key origin B" or "key treelet B" sets DIR_BITS B for a context that
sorts by origin or by treelet. A treelet line gives entry I of the treelet table
in cells, enabled unless it ends in "disabled". A box line gives entry I as a
float box, min and max as raw hex float32 words, which the driver converts to
the grid of its owner C (see driver_box). Entries without a line stay at their
reset value, disabled. A ray line gives the ray's context and its eight floats
as raw hex float32 words.

A file whose name begins with fp16_ is a case for the FP16 payload build. Its
rays and box bounds are rounded to binary16 and widened back to single before
anything else, so the expected order is that of the rounded rays.

Cells come from float64, which holds a single times 2^-e exactly. Direction
keys are computed on the decoded floats with Python integers only.
"""
import sys
from pathlib import Path

import numpy as np

DIR_BITS_MIN, DIR_BITS_MAX = 1, 5
N_TREELETS = 16
NO_TREELET = 31
MODES = ("origin", "direction", "treelet")
FP16_PREFIX = "fp16_"


def round_binary16(words):
    """Float32 words rounded to binary16 and widened back, as float32 words.

    NumPy rounds ties to even and keeps a NaN's payload as it can, so we apply the NaN rule
    ourselves: a quiet NaN with the sign and payload bits 21 to 13.
    """
    words = np.asarray(words, dtype=np.uint32)
    floats = words.view(np.float32)
    with np.errstate(over="ignore", under="ignore"):
        rounded = floats.astype(np.float16).astype(np.float32).view(np.uint32)
    quiet = (words & np.uint32(0x8000_0000)) | np.uint32(0x7FC0_0000) | (words & np.uint32(0x003F_E000))
    return np.where(np.isnan(floats), quiet, rounded).astype(np.uint32)


def scaled_floor(origin, exponent, base):
    """floor(o x 2^-e) - base before the clamp, +-inf for infinite origins."""
    with np.errstate(invalid="ignore"):
        scaled = np.ldexp(np.asarray(origin).astype(np.float64), -exponent)
        return np.floor(scaled) - np.float64(base)


def cells(origin, exponent, base):
    # Exact in float64: a single times 2^-e stays inside float64's range
    cell = np.nan_to_num(scaled_floor(origin, exponent, base), nan=0.0, posinf=1023.0,
                         neginf=0.0)
    return np.clip(cell, 0, 1023).astype(np.int64)


def on_grid(origin, exponent, base):
    """True where no clamp acts: the unclamped cell lies in 0 to 1023."""
    value = scaled_floor(origin, exponent, base)
    return (value >= 0) & (value <= 1023)


def morton(x, y, z):
    code = np.zeros_like(x)
    for i in range(10):
        code |= ((x >> i) & 1) << (3 * i + 2)
        code |= ((y >> i) & 1) << (3 * i + 1)
        code |= ((z >> i) & 1) << (3 * i)
    return code


def magnitude(word):
    """Magnitude of a float32 word that is not a NaN, as (infinite, |f| x 2^149)."""
    exponent = (word >> 23) & 0xFF
    fraction = word & 0x7FFFFF
    if exponent == 0xFF:
        return (1, 0)
    if exponent == 0:
        return (0, fraction)
    return (0, (fraction | 1 << 23) << (exponent - 1))


def direction_bin(minor, major, bits):
    top = (1 << bits) - 1
    if major[0]:
        return top if minor[0] else 0
    if major[1] == 0:
        return 0
    return min((minor[1] << bits) // major[1], top)


def direction_low(words, code, bits):
    """Low 30 key bits in direction mode: face, interleaved bins, top of the Morton code."""
    size = [magnitude(w) for w in words]
    if size[0] >= size[1] and size[0] >= size[2]:
        face, u, v = 0, 1, 2
    elif size[1] >= size[2]:
        face, u, v = 1, 0, 2
    else:
        face, u, v = 2, 0, 1
    u_bin = direction_bin(size[u], size[face], bits)
    v_bin = direction_bin(size[v], size[face], bits)
    pairs = 0
    for i in range(bits):
        pairs |= ((u_bin >> i) & 1) << (2 * i + 1)
        pairs |= ((v_bin >> i) & 1) << (2 * i)
    return face << 28 | pairs << (28 - 2 * bits) | code >> (2 * bits + 2)


def treelet_index(origins, context, exponent, base, table):
    """Lowest matching entry per ray of one context, or 31.

    origins holds one row of three float32 origins per ray. An entry matches when it
    is enabled and owned by the context, no origin cell was clamped, and the cells lie
    inside its box on every axis, bounds included.
    """
    inside = np.ones(len(origins), dtype=bool)
    axis_cells = []
    for k in range(3):
        inside &= on_grid(origins[:, k], exponent, base[k])
        axis_cells.append(cells(origins[:, k], exponent, base[k]))
    index = np.full(len(origins), NO_TREELET, dtype=np.int64)
    for i in range(N_TREELETS):
        entry = table.get(i)
        if entry is None or not entry["enable"] or entry["owner"] != context:
            continue
        match = inside.copy()
        for k in range(3):
            match &= (axis_cells[k] >= entry["low"][k]) & (axis_cells[k] <= entry["high"][k])
        index = np.where((index == NO_TREELET) & match, i, index)
    return index


def driver_box(minimum, maximum, exponent, base):
    """Driver conversion of a float box to cells: (enable, low, high).

    Each bound is clamped to the grid. A box that lies wholly off the grid on some
    axis is left disabled, since its clamped slab along the grid's edge would claim
    on-grid rays of other boxes.
    """
    words = np.array([minimum, maximum], dtype=np.uint32).view(np.float32)
    if np.isnan(words).any():
        raise ValueError("NaN bound in a box")
    low, high = [], []
    enable = True
    for k in range(3):
        below = scaled_floor(words[0, k], exponent, base[k])
        above = scaled_floor(words[1, k], exponent, base[k])
        if above < 0 or below > 1023:
            enable = False
        low.append(int(np.clip(below, 0, 1023)))
        high.append(int(np.clip(above, 0, 1023)))
    return enable, low, high


def parse_context(fields):
    """(context, exponent, base, mode, bits) of a context line, or None."""
    if len(fields) < 8 or fields[0] != "context" or fields[2] != "exp" or fields[4] != "base":
        return None
    grid = int(fields[1]), int(fields[3]), [int(v) for v in fields[5:8]]
    key = fields[8:]
    if not key:
        return (*grid, "origin", 3)
    if key in (["key", "origin"], ["key", "treelet"]):
        return (*grid, key[1], 3)
    if len(key) == 3 and key[0] == "key" and key[1] in MODES:
        bits = int(key[2])
        if DIR_BITS_MIN <= bits <= DIR_BITS_MAX:
            return (*grid, key[1], bits)
    return None


def parse_entry(fields):
    """(index, owner, kind, first, second, enable) of a treelet or box line, or None."""
    if fields[0] == "treelet":
        names = ["treelet", None, "owner", None, "low", None, None, None, "high"]
        if len(fields) not in (12, 13) or (len(fields) == 13 and fields[12] != "disabled"):
            return None
        radix = 10
    elif fields[0] == "box":
        names = ["box", None, "owner", None, "min", None, None, None, "max"]
        if len(fields) != 12:
            return None
        radix = 16
    else:
        return None
    if any(name is not None and fields[k] != name for k, name in enumerate(names)):
        return None
    index, owner = int(fields[1]), int(fields[3])
    first = [int(v, radix) for v in fields[5:8]]
    second = [int(v, radix) for v in fields[9:12]]
    if not 0 <= index < N_TREELETS or not 0 <= owner < 4:
        return None
    if radix == 10 and not all(0 <= v <= 1023 for v in first + second):
        return None
    return index, owner, fields[0], first, second, len(fields) == 12


def main(path):
    grids = {}
    entries = {}
    contexts, words = [], []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        context = parse_context(fields)
        entry = None if context is not None else parse_entry(fields)
        if context is not None:
            grids[context[0]] = context[1:]
        elif entry is not None:
            if entry[0] in entries:
                sys.exit(f"{path}:{number}: entry {entry[0]} given twice")
            entries[entry[0]] = entry
        elif fields[0] == "ray" and len(fields) == 10:
            contexts.append(int(fields[1]))
            words.append([int(v, 16) for v in fields[2:10]])
        else:
            sys.exit(f"{path}:{number}: cannot parse: {line}")
    if not words:
        sys.exit(f"{path}: no rays")
    fp16 = Path(path).name.startswith(FP16_PREFIX)
    if fp16:
        words = round_binary16(words).tolist()

    # Treelet table in cells, boxes converted on the grid of their owner
    table = {}
    for index, owner, kind, first, second, enable in entries.values():
        if kind == "box":
            if owner not in grids:
                sys.exit(f"{path}: box {index} of context {owner} has no context line")
            exponent, base = grids[owner][0], grids[owner][1]
            if fp16:
                first, second = round_binary16(first).tolist(), round_binary16(second).tolist()
            enable, first, second = driver_box(first, second, exponent, base)
        table[index] = {"owner": owner, "enable": enable, "low": first, "high": second}

    floats = np.array(words, dtype=np.uint32).view(np.float32)
    context = np.array(contexts, dtype=np.int64)
    nan = np.isnan(floats).any(axis=1)
    octant = (np.signbit(floats[:, 3]).astype(np.int64) << 2
              | np.signbit(floats[:, 4]).astype(np.int64) << 1
              | np.signbit(floats[:, 5]).astype(np.int64))

    code = np.zeros(len(words), dtype=np.int64)
    for c in np.unique(context):
        if int(c) not in grids:
            sys.exit(f"{path}: context {c} has rays but no context line")
        exponent, base, mode, bits = grids[int(c)]
        rows = np.flatnonzero(context == c)
        axis = [cells(floats[rows, k], exponent, base[k]) for k in range(3)]
        code[rows] = morton(*axis)
        if mode == "direction":
            for row in rows:
                if not nan[row]:
                    code[row] = direction_low(words[row][3:6], int(code[row]), bits)
        elif mode == "treelet":
            index = treelet_index(floats[rows, 0:3], int(c), exponent, base, table)
            code[rows] = index << 25 | code[rows] >> 5

    octant = np.where(nan, 7, octant)
    code = np.where(nan, (1 << 30) - 1, code)
    key = context << 33 | octant << 30 | code
    order = np.argsort(key, kind="stable")

    out = Path(path).with_suffix(".expected")
    rounding = ", each float rounded to binary16" if fp16 else ""
    with out.open("w") as handle:
        handle.write(f"# generated by cells.py from {Path(path).name}{rounding}: "
                     "index, key, NaN flag in sorted order\n")
        for index in order:
            handle.write(f"{index} {key[index]:09x} {int(nan[index])}\n")


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: cells.py CASE.vec")
    main(sys.argv[1])
