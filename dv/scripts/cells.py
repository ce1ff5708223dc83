#!/usr/bin/env python3
"""Expected keys and stable order for a directed ray vector file.

Reads NAME.vec and writes NAME.expected beside it: one line per ray in sorted
order with the ray's index in the file, its 35-bit key in hex and its NaN flag.

A vector file holds comment lines (starting with #), context lines and ray lines:

    context N exp E base X Y Z [key origin [B] | key direction B]
    ray N ox oy oz dx dy dz tmin tmax

A context line gives the grid of context N (CTX_EXP and CTX_BASE_X, _Y, _Z) and,
optionally, its key mode (CTX_KEY). Without a key clause the context sorts by
origin. With "key direction B" it sorts by direction keys with DIR_BITS B from 1
to 5, and "key origin B" sets DIR_BITS B for a context that still sorts by
origin. A ray line gives the ray's context and its eight floats as raw hex
float32 words.

Cells come from float64, which holds a single times 2^-e exactly. Direction
keys are computed on the decoded floats with Python integers only.
"""
import sys
from pathlib import Path

import numpy as np

DIR_BITS_MIN, DIR_BITS_MAX = 1, 5


def cells(origin, exponent, base):
    # Exact in float64: a single times 2^-e stays inside float64's range
    with np.errstate(invalid="ignore"):
        scaled = np.ldexp(origin.astype(np.float64), -exponent)
        cell = np.floor(scaled) - np.float64(base)
        cell = np.nan_to_num(cell, nan=0.0, posinf=1023.0, neginf=0.0)
    return np.clip(cell, 0, 1023).astype(np.int64)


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


def parse_context(fields):
    """(context, exponent, base, direction, bits) of a context line, or None."""
    if len(fields) < 8 or fields[0] != "context" or fields[2] != "exp" or fields[4] != "base":
        return None
    grid = int(fields[1]), int(fields[3]), [int(v) for v in fields[5:8]]
    key = fields[8:]
    if not key:
        return (*grid, False, 3)
    if key == ["key", "origin"]:
        return (*grid, False, 3)
    if len(key) == 3 and key[0] == "key" and key[1] in ("origin", "direction"):
        bits = int(key[2])
        if DIR_BITS_MIN <= bits <= DIR_BITS_MAX:
            return (*grid, key[1] == "direction", bits)
    return None


def main(path):
    grids = {}
    contexts, words = [], []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        context = parse_context(fields)
        if context is not None:
            grids[context[0]] = context[1:]
        elif fields[0] == "ray" and len(fields) == 10:
            contexts.append(int(fields[1]))
            words.append([int(v, 16) for v in fields[2:10]])
        else:
            sys.exit(f"{path}:{number}: cannot parse: {line}")
    if not words:
        sys.exit(f"{path}: no rays")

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
        exponent, base, direction, bits = grids[int(c)]
        rows = np.flatnonzero(context == c)
        axis = [cells(floats[rows, k], exponent, base[k]) for k in range(3)]
        code[rows] = morton(*axis)
        if direction:
            for row in rows:
                if not nan[row]:
                    code[row] = direction_low(words[row][3:6], int(code[row]), bits)

    octant = np.where(nan, 7, octant)
    code = np.where(nan, (1 << 30) - 1, code)
    key = context << 33 | octant << 30 | code
    order = np.argsort(key, kind="stable")

    out = Path(path).with_suffix(".expected")
    with out.open("w") as handle:
        handle.write(f"# generated by cells.py from {Path(path).name}: index, key, NaN flag in sorted order\n")
        for index in order:
            handle.write(f"{index} {key[index]:09x} {int(nan[index])}\n")


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: cells.py CASE.vec")
    main(sys.argv[1])
