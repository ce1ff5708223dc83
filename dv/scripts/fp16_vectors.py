#!/usr/bin/env python3
"""Checks that the fp16_*.vec cases hold every rounding corner the FP16 build needs.

Exits 1 and names each missing corner. We class and round each single here with integers on
its bit fields, so the NumPy rounding of cells.py is checked against the rules as well.
"""
import math
import sys
from fractions import Fraction
from pathlib import Path

from cells import round_binary16

CASES = Path(__file__).resolve().parent.parent / "tests" / "cases"

# Words the cases must hold, either sign
WORDS = {
    "65,504": 0x477F_E000,
    "largest single below 65,520": 0x477F_EFFF,
    "65,520": 0x477F_F000,
    "2^-24": 0x3380_0000,
    "below 2^-24": 0x337F_FFFF,
    "above 2^-24": 0x3380_0001,
    "2^-25": 0x3300_0000,
    "below 2^-25": 0x32FF_FFFF,
    "above 2^-25": 0x3300_0001,
}

# Words the cases must hold with this sign
SIGNED_WORDS = {
    "+0": 0x0000_0000,
    "-0": 0x8000_0000,
    "+infinity": 0x7F80_0000,
    "-infinity": 0xFF80_0000,
}


def quantum_shift(exponent):
    """Single ulps per binary16 quantum, as a shift, for a normal single exponent."""
    return 13 if exponent >= 113 else 126 - exponent


def classes(word):
    """Rounding corners that one single word meets."""
    found = set()
    sign = word >> 31
    exponent = (word >> 23) & 0xFF
    fraction = word & 0x7F_FFFF
    if exponent == 0xFF:
        if fraction == 0:
            return found
        kind = "quiet" if fraction >> 22 else "signalling"
        if (fraction >> 13) & 0x1FF == 0 and fraction & 0x1FFF:
            found.add(f"{kind} NaN, payload only in the low 13 bits, sign {sign}")
        return found
    if exponent == 0:
        if fraction:
            found.add("single subnormal")
        return found
    if exponent >= 143:
        found.add("overflow to infinity")
        return found
    shift = quantum_shift(exponent)
    if shift > 24:
        found.add("underflow to zero")
        return found
    significand = fraction | 1 << 23
    kept = significand >> shift
    rest = significand & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    binade = "subnormal" if exponent < 113 else "normal"
    if rest == half:
        found.add(f"tie to even {'up' if kept & 1 else 'down'}, {binade}")
    elif rest == half - 1:
        found.add(f"one ulp below a tie, {binade}")
    elif rest == half + 1:
        found.add(f"one ulp above a tie, {binade}")
    if shift >= 2 and rest & (half - 1) and rest != half - 1 and rest != half + 1:
        found.add(f"sticky bits, round bit {int(rest >= half)}")
    if rest > half or (rest == half and kept & 1):
        kept += 1
    if exponent < 113 and 0 < kept < 1024:
        found.add("subnormal result")
    if exponent < 113 and kept == 0:
        found.add("underflow to zero")
    if exponent >= 113 and (exponent - 112 + (kept >> 11)) >= 31:
        found.add("overflow to infinity")
    return found


def rounded(word):
    """Single rounded to binary16 and widened back, by the rules with integers."""
    sign = word & 0x8000_0000
    exponent = (word >> 23) & 0xFF
    fraction = word & 0x7F_FFFF
    if exponent == 0xFF:
        return word if fraction == 0 else sign | 0x7FC0_0000 | (fraction & 0x3F_E000)
    if exponent == 0 or quantum_shift(exponent) > 24:
        return sign
    shift = quantum_shift(exponent)
    significand = fraction | 1 << 23
    kept = significand >> shift
    rest = significand & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and kept & 1):
        kept += 1
    if kept == 0:
        return sign
    size = kept << shift
    scale = exponent
    while size >= 1 << 24:
        size >>= 1
        scale += 1
    if scale >= 143:
        return sign | 0x7F80_0000
    return sign | scale << 23 | (size & 0x7F_FFFF)


def value(word):
    """Exact value of a finite single."""
    exponent = (word >> 23) & 0xFF
    fraction = word & 0x7F_FFFF
    magnitude = Fraction(fraction, 1 << 149) if exponent == 0 else \
        Fraction((fraction | 1 << 23)) * Fraction(2) ** (exponent - 150)
    return -magnitude if word >> 31 else magnitude


def spacing(number):
    """Binary16 spacing at a value."""
    size = abs(number)
    if size < Fraction(1, 1 << 14):
        return Fraction(1, 1 << 24)
    power = 0
    while Fraction(2) ** (power + 1) <= size:
        power += 1
    while Fraction(2) ** power > size:
        power -= 1
    return Fraction(2) ** (power - 10)


def near_edges(number, step):
    """Sides ('below', 'above') from which a value lies within one spacing of a grid edge."""
    sides = set()
    edge = math.floor(number / step) * step
    above_edge = edge + step
    gap = spacing(number)
    if number != edge and number - edge <= gap:
        sides.add("above")
    if above_edge - number <= gap:
        sides.add("below")
    return sides


def main():
    found = set()
    problems = []
    files = [Path(name) for name in sys.argv[1:]] or sorted(CASES.glob("fp16_*.vec"))
    if not files:
        sys.exit("fp16_vectors: no fp16_*.vec cases")
    for path in files:
        grids, boxes, rays = {}, [], []
        for line in path.read_text().splitlines():
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "context":
                grids[int(fields[1])] = (int(fields[3]), [int(v) for v in fields[5:8]],
                                         fields[9] if len(fields) > 9 else "origin")
            elif fields[0] == "box":
                boxes.append((int(fields[3]), [int(v, 16) for v in fields[5:8]],
                              [int(v, 16) for v in fields[9:12]]))
            elif fields[0] == "ray":
                rays.append((int(fields[1]), [int(v, 16) for v in fields[2:10]]))

        expected = round_binary16([words for _, words in rays]).tolist() if rays else []
        for (context, words), script in zip(rays, expected):
            for word, scripted in zip(words, script):
                if rounded(word) != scripted:
                    problems.append(f"{path.name}: cells.py rounds 0x{word:08x} to "
                                    f"0x{scripted:08x}, the rules give 0x{rounded(word):08x}")
        for context, words in rays:
            for word in words:
                found |= classes(word)
                for name, pattern in WORDS.items():
                    if word & 0x7FFF_FFFF == pattern:
                        found.add(name)
                for name, pattern in SIGNED_WORDS.items():
                    if word == pattern:
                        found.add(name)

            # Origins near an edge of a cell that lies on the grid
            exponent, base, _ = grids[context]
            step = Fraction(2) ** exponent
            for axis in range(3):
                word = words[axis]
                if (word >> 23) & 0xFF == 0xFF:
                    continue
                number = value(word)
                cell = math.floor(number / step) - base[axis]
                if -1 <= cell <= 1024:
                    for side in near_edges(number, step):
                        found.add(f"origin {side} a cell edge within one spacing")

        # Origins near a box face, on the owner's context
        for owner, minimum, maximum in boxes:
            for bound in minimum + maximum:
                face = value(bound)
                gap = spacing(face)
                for context, words in rays:
                    if context != owner:
                        continue
                    for word in words[0:3]:
                        if (word >> 23) & 0xFF == 0xFF:
                            continue
                        number = value(word)
                        if 0 < face - number <= gap:
                            found.add("origin below a box face within one spacing")
                        if 0 < number - face <= gap:
                            found.add("origin above a box face within one spacing")

    needed = list(WORDS) + list(SIGNED_WORDS) + [
        "tie to even up, normal", "tie to even down, normal", "tie to even up, subnormal",
        "tie to even down, subnormal", "one ulp below a tie, normal", "one ulp above a tie, normal",
        "one ulp below a tie, subnormal", "one ulp above a tie, subnormal",
        "sticky bits, round bit 0", "sticky bits, round bit 1", "subnormal result",
        "underflow to zero", "overflow to infinity", "single subnormal",
        "signalling NaN, payload only in the low 13 bits, sign 0",
        "signalling NaN, payload only in the low 13 bits, sign 1",
        "quiet NaN, payload only in the low 13 bits, sign 0",
        "quiet NaN, payload only in the low 13 bits, sign 1",
        "origin below a cell edge within one spacing", "origin above a cell edge within one spacing",
        "origin below a box face within one spacing", "origin above a box face within one spacing",
    ]
    for problem in problems:
        print(problem)
    for name in needed:
        print(f"{'found' if name in found else 'MISSING':8} {name}")
        if name not in found:
            problems.append(name)
    print(f"fp16_vectors: {len(files)} files, " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
