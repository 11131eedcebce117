#!/usr/bin/env python3
"""Write the FADD test vectors for FP32 and BF16 from Berkeley SoftFloat."""

import argparse
import random
import sys
from fractions import Fraction
from pathlib import Path

import softfloatpy as sf

CANON_NAN = {"fp32": 0x7FC00000, "bf16": 0x7FC0}


# FORMATS
class Format:
    def __init__(self, name, frac_bits):
        self.name = name
        self.frac_bits = frac_bits
        self.width = 1 + 8 + frac_bits
        self.digits = self.width // 4
        self.frac_mask = (1 << frac_bits) - 1
        self.inf = 0xFF << frac_bits
        self.max_finite = (0xFE << frac_bits) | self.frac_mask
        self.sign_bit = 1 << (self.width - 1)

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_bits) | (frac & self.frac_mask)

    def fields(self, x):
        return x >> (self.width - 1), (x >> self.frac_bits) & 0xFF, x & self.frac_mask

    def is_nan(self, x):
        _, e, f = self.fields(x)
        return e == 0xFF and f != 0

    def is_inf(self, x):
        _, e, f = self.fields(x)
        return e == 0xFF and f == 0

    def value(self, x):
        """Exact value of a finite encoding."""
        s, e, f = self.fields(x)
        if e == 0:
            v = Fraction(f, 1 << self.frac_bits) * Fraction(2) ** -126
        else:
            v = Fraction((1 << self.frac_bits) | f, 1 << self.frac_bits) * Fraction(2) ** (e - 127)
        return -v if s else v

    def neighbours(self, v):
        """Representable magnitudes just below and above a finite |v|."""
        v = abs(v)
        lo = 0
        hi = self.max_finite
        while hi - lo > 1:
            mid = (lo + hi) // 2
            if self.value(mid) <= v:
                lo = mid
            else:
                hi = mid
        return lo, hi


FP32 = Format("fp32", 23)
BF16 = Format("bf16", 7)


# REFERENCE SUMS FROM SOFTFLOAT
def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def softfloat_sum(fmt, a, b):
    if fmt is FP32:
        s = bits32(sf.f32_add(f32(a), f32(b)))
        return CANON_NAN["fp32"] if FP32.is_nan(s) else s
    wide = sf.f32_add(sf.bf16_to_f32(bf16(a)), sf.bf16_to_f32(bf16(b)))
    s = int.from_bytes(sf.f32_to_bf16(wide).to_bytes(), "big")
    return CANON_NAN["bf16"] if BF16.is_nan(s) else s


def bf16(bits):
    return sf.BFloat16.from_bytes(bits.to_bytes(2, "big"))


# CASE CLASSIFICATION
def rounding_kind(fmt, a, b):
    """'tie_up', 'tie_down', 'exact' or 'inexact' for a finite sum."""
    v = fmt.value(a) + fmt.value(b)
    lo, hi = fmt.neighbours(v)
    if fmt.value(lo) == abs(v):
        return "exact"
    mid = (fmt.value(lo) + fmt.value(hi)) / 2
    if abs(v) != mid:
        return "inexact"
    return "tie_down" if lo % 2 == 0 else "tie_up"


# DIRECTED CASES
def directed(fmt, rng):
    fb = fmt.frac_bits
    top = fmt.frac_mask
    cases = []

    def both(a, b):
        cases.append((a, b))
        cases.append((b, a))

    def rand_normal(sign=None, lo=1, hi=254):
        s = rng.getrandbits(1) if sign is None else sign
        return fmt.pack(s, rng.randint(lo, hi), rng.getrandbits(fb))

    def rand_sub(sign=None):
        s = rng.getrandbits(1) if sign is None else sign
        return fmt.pack(s, 0, rng.randint(1, top))

    zeros = [fmt.pack(0, 0, 0), fmt.pack(1, 0, 0)]
    infs = [fmt.inf, fmt.inf | fmt.sign_bit]
    smallest_sub = [fmt.pack(s, 0, 1) for s in (0, 1)]
    largest_sub = [fmt.pack(s, 0, top) for s in (0, 1)]
    smallest_norm = [fmt.pack(s, 1, 0) for s in (0, 1)]
    largest = [fmt.max_finite, fmt.max_finite | fmt.sign_bit]
    finite = zeros + smallest_sub + largest_sub + smallest_norm + largest
    finite += [rand_normal() for _ in range(8)] + [rand_sub() for _ in range(4)]

    # NaN, quiet and signalling, any payload, either or both operands
    quiet = [fmt.pack(s, 0xFF, (1 << (fb - 1)) | p) for s in (0, 1)
             for p in (0, 1, top >> 1, rng.getrandbits(fb - 1))]
    signalling = [fmt.pack(s, 0xFF, p) for s in (0, 1)
                  for p in (1, top >> 1, 1 << (fb - 2), rng.randint(1, top >> 1))]
    nans = quiet + signalling
    for n in nans:
        for other in finite + infs:
            both(n, other)
    for n in nans:
        for m in nans:
            cases.append((n, m))

    # infinities
    for i in infs:
        for j in infs:
            cases.append((i, j))
        for other in finite:
            both(i, other)

    # zeros of both signs, and x + (-x)
    for z in zeros:
        for w in zeros:
            cases.append((z, w))
    for x in finite + [rand_normal() for _ in range(40)] + [rand_sub() for _ in range(20)]:
        both(x, x ^ fmt.sign_bit)
    for z in zeros:
        for x in finite:
            both(z, x)

    # subnormal plus subnormal, same and opposite signs
    for _ in range(400):
        both(rand_sub(), rand_sub())

    # a normal result from subnormals
    for _ in range(200):
        f1 = rng.randint(top >> 1, top)
        f2 = rng.randint((1 << fb) - f1, top)
        s = rng.getrandbits(1)
        both(fmt.pack(s, 0, f1), fmt.pack(s, 0, f2))

    # subnormal results from normals near the bottom of the range
    for _ in range(400):
        e = rng.randint(1, 3)
        a = fmt.pack(0, e, rng.getrandbits(fb))
        b = fmt.pack(1, rng.randint(1, e), rng.getrandbits(fb))
        if rng.getrandbits(1):
            a, b = a ^ fmt.sign_bit, b ^ fmt.sign_bit
        both(a, b)
    for _ in range(100):
        both(rand_normal(0, 1, 1), rand_sub(1))

    # overflow to infinity, and the largest finite values
    for s in (0, 1):
        big = fmt.pack(s, 0xFE, top)
        half_ulp = fmt.pack(s, 0xFE - fb - 1, 0)
        below_half = fmt.pack(s, 0xFE - fb - 2, top)
        above_half = fmt.pack(s, 0xFE - fb - 1, 1)
        for other in (big, half_ulp, below_half, above_half, fmt.pack(s, 0xFE, 0),
                      fmt.pack(s, 0xFD, top), big ^ fmt.sign_bit, fmt.pack(s ^ 1, 0xFE, top - 1),
                      fmt.pack(s ^ 1, 0xFE - fb - 1, 0), fmt.pack(s, 1, 0)):
            both(big, other)
        for _ in range(100):
            both(rand_normal(s, 0xFC, 0xFE), rand_normal(s, 0xF0, 0xFE))

    # ties to even in both directions, from exact arithmetic
    ties = {"tie_up": 0, "tie_down": 0}
    want = 300
    while min(ties.values()) < want:
        ea = rng.randint(fb + 3, 0xFE)
        a = rand_normal(None, ea, ea)
        # an operand with its low bits clear reaches a's last bit often halfway
        eb = ea - rng.randint(1, fb + 1)
        clear = rng.randint(0, fb)
        b = fmt.pack(rng.getrandbits(1), eb, rng.getrandbits(fb) & ~((1 << clear) - 1))
        if fmt.is_inf(b) or fmt.is_nan(b):
            continue
        kind = rounding_kind(fmt, a, b)
        if kind in ties and ties[kind] < want:
            ties[kind] += 1
            both(a, b)

    # massive cancellation
    for _ in range(600):
        e = rng.randint(1, 0xFE)
        a = fmt.pack(0, e, rng.getrandbits(fb))
        close = rng.choice([e, e, max(1, e - 1), min(0xFE, e + 1)])
        flips = rng.getrandbits(rng.randint(1, 4))
        b = fmt.pack(1, close, (a & fmt.frac_mask) ^ flips)
        if rng.getrandbits(1):
            a, b = a ^ fmt.sign_bit, b ^ fmt.sign_bit
        both(a, b)
    for e in range(1, 0xFF):
        both(fmt.pack(0, e, 0), fmt.pack(1, e - 1, top) if e > 1 else fmt.pack(1, 0, top))
    return cases


# RANDOM PAIRS
def random_pairs(fmt, rng, count):
    fb = fmt.frac_bits
    pairs = []
    for i in range(count):
        mode = i % 4
        if mode == 0:
            pairs.append((rng.getrandbits(fmt.width), rng.getrandbits(fmt.width)))
            continue
        # close exponents exercise alignment, carry and normalisation
        ea = rng.randint(0, 0xFE)
        span = (2, fb + 3, 40)[mode - 1]
        eb = min(0xFE, max(0, ea + rng.randint(-span, span)))
        a = fmt.pack(rng.getrandbits(1), ea, rng.getrandbits(fb))
        b = fmt.pack(rng.getrandbits(1), eb, rng.getrandbits(fb))
        if rng.getrandbits(3) == 0:
            # short fractions make exact sums and ties common
            keep = rng.randint(0, fb)
            b &= ~((1 << (fb - keep)) - 1) | ~fmt.frac_mask
        pairs.append((a, b))
    return pairs


# OUTPUT
def write(fmt, path, cases, command):
    with open(path, "w") as out:
        out.write(f"# generated by dv/gen_fp_vectors.py: {command}\n")
        for a, b in cases:
            s = softfloat_sum(fmt, a, b)
            out.write(f"{a:0{fmt.digits}x} {b:0{fmt.digits}x} {s:0{fmt.digits}x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=120000, help="random pairs per format")
    parser.add_argument("--out", default=str(Path(__file__).parent / "tests" / "cases"))
    args = parser.parse_args()
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    command = f"python3 dv/gen_fp_vectors.py --seed {args.seed} --random {args.random}"
    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    for fmt in (FP32, BF16):
        rng = random.Random(f"{args.seed}-{fmt.name}")
        cases = directed(fmt, rng)
        n_directed = len(cases)
        cases += random_pairs(fmt, rng, args.random)
        path = out_dir / f"fp_add_{fmt.name}.txt"
        write(fmt, path, cases, command)
        print(f"{path}: {n_directed} directed and {args.random} random cases", file=sys.stderr)


if __name__ == "__main__":
    main()
