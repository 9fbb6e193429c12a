#!/usr/bin/env python3
# Floating-point add vectors for the atomic unit
#
# Expected sums come from softfloatpy with round to nearest even, and every
# NaN result is replaced by the default quiet NaN of the format. The files are
# committed, so CI never runs this script. To rewrite them, run it from the
# repository root in a Python with softfloatpy 1.2.3.post1 installed:
#
#   python3 -m venv venv
#   venv/bin/pip install softfloatpy==1.2.3.post1
#   venv/bin/python dv/unit/trm_atomic_arith/gen_fp_vectors.py
#
# The random source has a fixed seed, so the same files come out every time.

import argparse
import random
import sys
from dataclasses import dataclass
from importlib import metadata
from pathlib import Path

import softfloatpy as sf

SEED = 31415
OUT_DIR = Path("dv/tests/cases/atomic_fp")
CHAINS = 6
CHAIN_STEPS = 200
RANDOM_PER_KIND = 300
RANDOM_BITS = 1000


@dataclass(frozen=True)
class Format:
    name: str
    width: int
    exp_bits: int
    frac_bits: int
    kind: type
    add: object
    default_nan: int

    @property
    def exp_max(self):
        return (1 << self.exp_bits) - 1

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_bits) | frac

    def unpack(self, bits):
        frac = bits & ((1 << self.frac_bits) - 1)
        exp = (bits >> self.frac_bits) & self.exp_max
        return bits >> (self.width - 1), exp, frac

    def is_nan(self, bits):
        _, exp, frac = self.unpack(bits)
        return exp == self.exp_max and frac != 0

    def is_finite(self, bits):
        return self.unpack(bits)[1] != self.exp_max

    def sum(self, a, b):
        value = self.add(self.kind.from_bytes(a.to_bytes(self.width // 8, "big")),
                         self.kind.from_bytes(b.to_bytes(self.width // 8, "big")))
        result = int.from_bytes(value.to_bytes(), "big")
        return self.default_nan if self.is_nan(result) else result


FP32 = Format("fp32", 32, 8, 23, sf.Float32, sf.f32_add, 0x7FC00000)
FP64 = Format("fp64", 64, 11, 52, sf.Float64, sf.f64_add, 0x7FF8000000000000)


def corner_values(fmt):
    frac_max = (1 << fmt.frac_bits) - 1
    quiet = 1 << (fmt.frac_bits - 1)
    values = []
    for sign in (0, 1):
        values += [
            fmt.pack(sign, 0, 0),                    # zero
            fmt.pack(sign, 0, 1),                    # smallest subnormal
            fmt.pack(sign, 0, frac_max),             # largest subnormal
            fmt.pack(sign, 0, quiet),                # subnormal, top fraction bit
            fmt.pack(sign, 1, 0),                    # smallest normal
            fmt.pack(sign, 1, 1),
            fmt.pack(sign, fmt.exp_max >> 1, 0),     # one
            fmt.pack(sign, fmt.exp_max >> 1, 1),     # one and an ulp
            fmt.pack(sign, fmt.exp_max - 1, frac_max),  # largest finite
            fmt.pack(sign, fmt.exp_max - 1, 0),
            fmt.pack(sign, fmt.exp_max, 0),          # infinity
            fmt.pack(sign, fmt.exp_max, quiet),      # quiet NaN
            fmt.pack(sign, fmt.exp_max, 1),          # signaling NaN
        ]
    values.append(fmt.pack(0, fmt.exp_max, quiet | 0x5A5))  # quiet NaN with a payload
    return values


def random_finite(fmt, rng, exp_low=0, exp_high=None):
    exp_high = fmt.exp_max - 1 if exp_high is None else exp_high
    exp = rng.randint(max(exp_low, 0), min(exp_high, fmt.exp_max - 1))
    return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_bits))


def near_exponent(fmt, rng, base_exp, spread):
    exp = min(max(base_exp + rng.randint(-spread, spread), 0), fmt.exp_max - 1)
    return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_bits))


def negate(fmt, bits):
    return bits ^ (1 << (fmt.width - 1))


def tie_operand(fmt, rng, a):
    # Build an addend at or near half an ulp of a, so the exact sum sits on or
    # next to a rounding boundary
    sign, exp, _ = fmt.unpack(a)
    shift = fmt.frac_bits + rng.choice((1, 1, 1, 2))
    b_exp = exp - shift
    if b_exp < 1:
        return None
    roll = rng.random()
    if roll < 0.5:
        frac = 0
    elif roll < 0.75:
        frac = rng.getrandbits(3) << (fmt.frac_bits - 3)
    else:
        frac = 1 << rng.randrange(fmt.frac_bits)
    return fmt.pack(sign ^ rng.getrandbits(1), b_exp, frac)


def pairs_for(fmt, rng):
    pairs = []

    # Every pair of corner values
    corners = corner_values(fmt)
    pairs += [(a, b) for a in corners for b in corners]

    # Exact cancellation, normal and subnormal
    for _ in range(RANDOM_PER_KIND):
        a = random_finite(fmt, rng) if rng.random() < 0.7 else random_finite(fmt, rng, 0, 0)
        pairs.append((a, negate(fmt, a)))

    # Sums on and near a round-to-even tie
    count = 0
    while count < RANDOM_PER_KIND:
        a = random_finite(fmt, rng, fmt.frac_bits + 3)
        b = tie_operand(fmt, rng, a)
        if b is not None:
            pairs.append((a, b) if rng.getrandbits(1) else (b, a))
            count += 1

    # Round-ups whose carry runs through a random number of trailing ones
    frac_mask = (1 << fmt.frac_bits) - 1
    for _ in range(RANDOM_PER_KIND):
        ones = rng.randint(1, fmt.frac_bits)
        frac = ((rng.getrandbits(fmt.frac_bits) << (ones + 1)) | ((1 << ones) - 1)) & frac_mask
        exp = rng.randint(fmt.frac_bits + 3, fmt.exp_max - 1)
        sign = rng.getrandbits(1)
        above_half = fmt.pack(sign, exp - fmt.frac_bits - 1, rng.getrandbits(fmt.frac_bits) | 1)
        pairs.append((fmt.pack(sign, exp, frac), above_half))

    # Sums near the largest finite value, many of which overflow
    for _ in range(RANDOM_PER_KIND):
        sign = rng.getrandbits(1)
        a = fmt.pack(sign, fmt.exp_max - 1, rng.getrandbits(fmt.frac_bits))
        b = near_exponent(fmt, rng, fmt.exp_max - 1, fmt.frac_bits + 4)
        b = (b & ~(1 << (fmt.width - 1))) | ((sign ^ (rng.random() < 0.2)) << (fmt.width - 1))
        pairs.append((a, b))

    # Close opposite values near the smallest normal, whose sums are subnormal
    for _ in range(RANDOM_PER_KIND):
        a = near_exponent(fmt, rng, 1, 2)
        b = near_exponent(fmt, rng, 1, 2)
        b = (b & ~(1 << (fmt.width - 1))) | ((1 - (a >> (fmt.width - 1))) << (fmt.width - 1))
        pairs.append((a, b))

    # Subnormal with subnormal or small normal
    for _ in range(RANDOM_PER_KIND):
        pairs.append((random_finite(fmt, rng, 0, 0), random_finite(fmt, rng, 0, 2)))

    # Exponent differences across the whole alignment range
    for _ in range(3 * RANDOM_PER_KIND):
        a = random_finite(fmt, rng, 1)
        _, exp, _ = fmt.unpack(a)
        b = near_exponent(fmt, rng, exp, fmt.frac_bits + 8)
        pairs.append((a, b) if rng.getrandbits(1) else (b, a))

    # Close magnitudes of opposite sign, for long cancellations
    for _ in range(RANDOM_PER_KIND):
        a = random_finite(fmt, rng)
        flips = rng.getrandbits(rng.randint(1, fmt.frac_bits))
        b = negate(fmt, a ^ flips)
        pairs.append((a, b))

    # Any bits at all
    for _ in range(RANDOM_BITS):
        pairs.append((rng.getrandbits(fmt.width), rng.getrandbits(fmt.width)))
    return pairs


def chain_lines(fmt, rng):
    # Interleave the chains so that line i continues the chain of line i - CHAINS.
    # A chain restarts from a fresh value after a NaN or an infinity.
    accumulators = [random_finite(fmt, rng, fmt.exp_max // 2 - 8, fmt.exp_max // 2 + 8)
                    for _ in range(CHAINS)]
    lines = []
    for step in range(CHAIN_STEPS * CHAINS):
        chain = step % CHAINS
        a = accumulators[chain]
        if not fmt.is_finite(a) or rng.random() < 0.01:
            a = random_finite(fmt, rng, 1)
        _, exp, _ = fmt.unpack(a)
        roll = rng.random()
        if roll < 0.05:
            b = negate(fmt, a)
        elif roll < 0.15:
            b = tie_operand(fmt, rng, a) or random_finite(fmt, rng)
        elif roll < 0.2:
            b = rng.choice(corner_values(fmt))
        else:
            b = near_exponent(fmt, rng, exp, 4)
        result = fmt.sum(a, b)
        lines.append((a, b, result))
        accumulators[chain] = result
    return lines


def write_file(path, fmt, what, lines, version):
    digits = fmt.width // 4
    with open(path, "w") as handle:
        handle.write(f"# Generated by gen_fp_vectors.py with softfloatpy {version}\n")
        handle.write(f"# {fmt.name} add, round to nearest even, {what}\n")
        handle.write("# Each line holds old, operand and the expected sum in hexadecimal.\n")
        for a, b, result in lines:
            handle.write(f"{a:0{digits}x} {b:0{digits}x} {result:0{digits}x}\n")
    print(f"wrote {len(lines)} vectors to {path}")


def main():
    parser = argparse.ArgumentParser(description="Write the floating-point add vectors.")
    parser.add_argument("--out", type=Path, default=OUT_DIR)
    args = parser.parse_args()

    version = metadata.version("softfloatpy")
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    for fmt in (FP32, FP64):
        print(f"computing {fmt.name} vectors")
        pairs = pairs_for(fmt, rng)
        lines = [(a, b, fmt.sum(a, b)) for a, b in pairs]
        write_file(args.out / f"{fmt.name}.txt", fmt, "independent operations", lines, version)
        write_file(args.out / f"{fmt.name}_chain.txt", fmt,
                   f"{CHAINS} interleaved dependent chains", chain_lines(fmt, rng), version)
    return 0


if __name__ == "__main__":
    sys.exit(main())
