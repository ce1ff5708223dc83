#!/usr/bin/env python3
"""Writes the direction-key vector files dir_corners, dir_corners_fine and dir_random."""
import random
import struct
import sys
from pathlib import Path

FORMAT = ("# context N exp E base X Y Z [key origin [B] | key direction B], "
          "then ray CONTEXT ox oy oz dx dy dz tmin tmax as float32 words")
PLUS_INF = 0x7F800000
FLT_MAX = 0x7F7FFFFF
ONE = 0x3F800000
TMIN, TMAX = 0x00000000, 0x447A0000
MAX_RAYS = 1023


def float_of(mantissa, exponent):
    """Word of mantissa x 2^exponent, which must be exact in float32."""
    if mantissa == 0:
        return 0
    while mantissa >= 1 << 24:
        assert mantissa & 1 == 0
        mantissa >>= 1
        exponent += 1
    while mantissa < 1 << 23 and exponent > -149:
        mantissa <<= 1
        exponent -= 1
    while exponent < -149:
        assert mantissa & 1 == 0
        mantissa >>= 1
        exponent += 1
    if mantissa < 1 << 23:
        return mantissa
    biased = exponent + 150
    assert biased < 255
    return biased << 23 | (mantissa & 0x7FFFFF)


def word_of(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


class Corners:
    def __init__(self, rng):
        self.rng = rng
        self.list = []

    def normal(self, low=1, high=254):
        return self.rng.randint(low, high) << 23 | self.rng.getrandbits(23)

    def denormal(self):
        return self.rng.randint(1, 0x7FFFFF)

    def smaller(self, word):
        return self.rng.randint(0, word - 1) if word else 0

    def add(self, x, y, z):
        self.list.append([w | self.rng.getrandbits(1) << 31 for w in (x, y, z)])

    def permutations(self, a, b, c):
        for order in ((a, b, c), (a, c, b), (b, a, c), (b, c, a), (c, a, b), (c, b, a)):
            self.add(*order)

    def shuffled(self, a, b, c):
        words = [a, b, c]
        self.rng.shuffle(words)
        self.add(*words)

    def build(self):
        # Examples of the specification
        self.add(0x40000000, 0x3F000000, 0xBFC00000)
        self.add(0x3E800000, 0xC0800000, 0x40400000)
        self.add(ONE, ONE, 0x3FC00000)
        self.add(ONE, 0xBF800000, 0x3F000000)
        self.add(PLUS_INF, 0x7E000000, 0)
        self.add(PLUS_INF, 0xFF800000, ONE)
        self.add(0x00800000, 0x00700000, 0)

        # Ties between axes, with the major and between the minors
        major = self.normal()
        minor = self.smaller(major)
        self.permutations(major, major, minor)
        self.permutations(major, minor, minor)
        self.add(major, major, major)
        self.shuffled(1, 1, 0)
        self.shuffled(FLT_MAX, FLT_MAX, ONE)

        # Exponent gaps of b and b+1, the minor's mantissa equal and one ulp either side
        for bits in range(1, 6):
            for gap in (bits, bits + 1):
                major = self.normal(gap + 2, 253)
                same = major - (gap << 23)
                for minor in (same, same - 1, same + 1):
                    self.shuffled(major, minor, self.smaller(minor))

        # Minors at k/2^b of the major and one ulp either side, normal and denormal majors
        for bits in range(1, 6):
            for denormal in (False, True):
                k = self.rng.randint(1, (1 << bits) - 1)
                if denormal:
                    mantissa, exponent = self.rng.randint(1, (1 << 18) - 1) << 5, -149
                else:
                    mantissa = ((1 << 18) | self.rng.getrandbits(18)) << 5
                    exponent = self.rng.randint(-149, 104)
                major = float_of(mantissa, exponent)
                minor = float_of(mantissa * k, exponent - bits)
                self.shuffled(major, minor, 0)
                self.shuffled(major, minor - 1, self.smaller(minor))
                self.shuffled(major, minor + 1, 0)

        # Denormal majors and minors
        major = self.denormal()
        self.shuffled(major, self.smaller(major), 0)
        self.shuffled(self.normal(1, 20), self.denormal(), self.denormal())
        self.shuffled(0x007FFFFF, 1, 0)
        self.shuffled(0x00800000, 0x007FFFFF, 1)

        # Zeros of either sign, the all-zero direction in every octant
        for signs in range(8):
            self.list.append([(signs >> 2 & 1) << 31, (signs >> 1 & 1) << 31, (signs & 1) << 31])
        self.add(self.normal(), 0, 0)
        self.add(0, self.denormal(), 0)
        self.add(0, 0, self.normal())

        # Infinite majors with minors of 2^(128-b), FLT_MAX and infinity
        for bits in range(1, 6):
            power = (255 - bits) << 23
            self.shuffled(PLUS_INF, power, 0)
            self.shuffled(PLUS_INF, power + 1, power - 1)
        for words in ((PLUS_INF, FLT_MAX, 0), (PLUS_INF, PLUS_INF, 0), (PLUS_INF, PLUS_INF, FLT_MAX),
                      (PLUS_INF, PLUS_INF, PLUS_INF), (PLUS_INF, 0, 0), (PLUS_INF, 1, 0),
                      (PLUS_INF, FLT_MAX, FLT_MAX)):
            self.shuffled(*words)
        return self.list

    def near(self):
        """Direction with components within eight binades, so every bin can be reached."""
        top = self.rng.randint(8, 254)
        return [self.rng.getrandbits(1) << 31 | (top - self.rng.randint(0, 7)) << 23
                | self.rng.getrandbits(23) for _ in range(3)]


def origin(rng, exponent, base):
    return [word_of((b + rng.uniform(-8, 1032)) * 2.0 ** exponent) for b in base]


def nan(rng):
    return rng.choice([0x7FC00000, 0x7F800001, 0xFFFFFFFF, 0xFF800000 | rng.randint(1, 0x7FFFFF)])


def context_line(number, exponent, base, key):
    return f"context {number} exp {exponent} base {base[0]} {base[1]} {base[2]}{key}"


def ray_line(number, words):
    return f"ray {number} " + " ".join(f"{w:08x}" for w in words)


def write(path, title, contexts, rays):
    assert len(rays) <= MAX_RAYS, len(rays)
    lines = [f"# generated by dir_cases.py: {title}", FORMAT]
    lines += [context_line(*c) for c in contexts]
    lines += [ray_line(*r) for r in rays]
    path.write_text("\n".join(lines) + "\n")


def corner_rays(rng, contexts):
    rays = []
    for number, exponent, base, _ in contexts:
        corners = Corners(rng).build()
        for direction in corners:
            rays.append((number, origin(rng, exponent, base) + direction + [TMIN, TMAX]))
        for lane in range(8):
            words = origin(rng, exponent, base) + Corners(rng).near() + [TMIN, TMAX]
            words[lane] = nan(rng)
            rays.append((number, words))
    rng.shuffle(rays)
    return rays


def random_rays(rng, contexts, count):
    rays = []
    corners = Corners(rng)
    while len(rays) < count:
        number, exponent, base, _ = rng.choice(contexts)
        draw = rng.random()
        if draw < 0.25 and rays:
            earlier = rng.choice(rays)[1]
            words = earlier[:6] + [TMIN, word_of(rng.uniform(1, 1000))]
        elif draw < 0.4:
            words = [rng.getrandbits(32) for _ in range(8)]
        else:
            words = origin(rng, exponent, base) + corners.near() + [TMIN, TMAX]
        rays.append((number, words))
    return rays


def main(folder):
    rng = random.Random(20)
    folder = Path(folder)

    contexts = [(0, 0, (-512, -512, -512), " key direction 1"),
                (1, -1, (-700, -300, -512), " key direction 2"),
                (2, 2, (-128, -128, -128), " key direction 3"),
                (3, 0, (-512, -512, -512), "")]
    write(folder / "dir_corners.vec",
          "direction-key corners with DIR_BITS 1, 2 and 3, and a context with origin keys",
          contexts, corner_rays(rng, contexts))

    contexts = [(0, 0, (-512, -512, -512), " key direction 4"),
                (1, 1, (-256, -300, -200), " key direction 5"),
                (2, 0, (-512, -512, -512), " key origin 5"),
                (3, -3, (-4000, -4096, -3000), " key direction 3")]
    write(folder / "dir_corners_fine.vec",
          "direction-key corners with DIR_BITS 4, 5 and 3, and origin keys with DIR_BITS 5",
          contexts, corner_rays(rng, contexts))

    contexts = [(0, 0, (-512, -512, -512), " key direction 2"),
                (1, 2, (-100, -150, -200), " key origin"),
                (2, -1, (-900, -1100, -1000), " key direction 4"),
                (3, 0, (-600, -400, -500), " key direction 5")]
    write(folder / "dir_random.vec",
          "random rays, a quarter repeating an earlier ray, over both key modes",
          contexts, random_rays(rng, contexts, 1000))


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: dir_cases.py CASES_FOLDER")
    main(sys.argv[1])
