#!/usr/bin/env python3
"""Expected-value vectors for the arithmetic unit testbench.

Lane vectors come from Berkeley SoftFloat (softfloatpy) with round-near-even and NaN results
canonicalized. BF16 inputs are widened with ml-dtypes. Every file is generated at a fixed seed.
"""

import argparse
import pathlib
import random

import ml_dtypes
import numpy as np
import softfloatpy as sf

FLAG_INVALID = 1
FLAG_OVERFLOW = 2


class Fmt:
    def __init__(self, name, exp_w, frac_w, cls, mul_add):
        self.name = name
        self.exp_w = exp_w
        self.frac_w = frac_w
        self.width = 1 + exp_w + frac_w
        self.cls = cls
        self.mul_add = mul_add
        self.bias = (1 << (exp_w - 1)) - 1
        self.exp_max = (1 << exp_w) - 1
        self.qnan = (self.exp_max << frac_w) | (1 << (frac_w - 1))
        self.mask = (1 << self.width) - 1
        self.digits = self.width // 4

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def is_nan(self, x):
        return ((x >> self.frac_w) & self.exp_max) == self.exp_max and (x & ((1 << self.frac_w) - 1))

    def to_sf(self, x):
        return self.cls.from_bytes(x.to_bytes(self.width // 8, "big"))

    def from_sf(self, v):
        return int.from_bytes(v.to_bytes(), "big")


FP32 = Fmt("fp32", 8, 23, sf.Float32, sf.f32_mul_add)
FP64 = Fmt("fp64", 11, 52, sf.Float64, sf.f64_mul_add)


def fma(fmt, a, b, c):
    """Model fma with its invalid and overflow flags."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_exception_flags(0)
    r = fmt.from_sf(fmt.mul_add(fmt.to_sf(a), fmt.to_sf(b), fmt.to_sf(c)))
    raised = int(sf.get_exception_flags())
    if fmt.is_nan(r):
        r = fmt.qnan
    flags = 0
    if raised & int(sf.ExceptionFlag.INVALID):
        flags |= FLAG_INVALID
    if raised & int(sf.ExceptionFlag.OVERFLOW):
        flags |= FLAG_OVERFLOW
    return r, flags


def special_values(fmt, rng):
    f = fmt.frac_w
    vals = [
        0,
        1,
        (1 << f) - 1,
        1 << f,
        fmt.pack(0, fmt.bias, 0),
        fmt.pack(0, fmt.bias, 1),
        fmt.pack(0, fmt.bias - 1, (1 << f) - 1),
        fmt.pack(0, fmt.exp_max - 1, (1 << f) - 1),
        fmt.pack(0, fmt.exp_max - 1, 0),
        fmt.pack(0, fmt.exp_max, 0),
        fmt.qnan,
        fmt.pack(0, fmt.exp_max, 1),
        fmt.pack(0, fmt.exp_max, (1 << (f - 1)) - 1),
        fmt.pack(0, fmt.exp_max, (1 << f) - 1),
        fmt.pack(0, 1, 0),
        fmt.pack(0, 2, 5),
        rng.getrandbits(f),
    ]
    return vals + [v | (1 << (fmt.width - 1)) for v in vals]


def rand_float(fmt, rng, exp_lo=None, exp_hi=None):
    lo = 1 if exp_lo is None else exp_lo
    hi = fmt.exp_max - 1 if exp_hi is None else exp_hi
    exp = rng.randint(max(lo, 0), min(hi, fmt.exp_max - 1))
    return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))


def short_float(fmt, rng, bits, exp):
    """A float with only a few significand bits, so products are exact."""
    frac = rng.getrandbits(bits) << (fmt.frac_w - bits)
    return fmt.pack(rng.getrandbits(1), exp, frac)


def lane_cases(fmt, seed, count):
    rng = random.Random(seed)
    b = fmt.bias
    cases = []

    def add(group, a, bb, c, skip=0):
        if skip:
            cases.append((group, a, bb, c, 1, c, 0))
        else:
            r, fl = fma(fmt, a, bb, c)
            cases.append((group, a, bb, c, 0, r, fl))

    specials = special_values(fmt, rng)
    for a in specials:
        for bb in specials:
            add("special", a, bb, rng.choice(specials))
    for _ in range(count // 8):
        add("special_c", rng.choice(specials), rand_float(fmt, rng), rng.choice(specials))

    for _ in range(count // 4):
        add("random", rand_float(fmt, rng), rand_float(fmt, rng), rand_float(fmt, rng))
    for _ in range(count // 8):
        add("rawbits", rng.getrandbits(fmt.width), rng.getrandbits(fmt.width),
            rng.getrandbits(fmt.width))

    # similar exponents, where alignment and cancellation matter
    for _ in range(count // 4):
        ea = rng.randint(b - 20, b + 20)
        eb = rng.randint(b - 20, b + 20)
        a = rand_float(fmt, rng, ea, ea)
        bb = rand_float(fmt, rng, eb, eb)
        ec = ea + eb - b + rng.randint(-fmt.frac_w - 4, fmt.frac_w + 4)
        add("aligned", a, bb, rand_float(fmt, rng, ec, ec))

    # c = -round(a b) leaves the product rounding error, or zero when a b is exact
    for _ in range(count // 8):
        a = rand_float(fmt, rng, b - 30, b + 30)
        bb = rand_float(fmt, rng, b - 30, b + 30)
        p, _ = fma(fmt, a, bb, 1 << (fmt.width - 1))
        add("cancel_residual", a, bb, p ^ (1 << (fmt.width - 1)))
    for _ in range(count // 16):
        bits = fmt.frac_w // 2 - 1
        a = short_float(fmt, rng, bits, rng.randint(b - 40, b + 40))
        bb = short_float(fmt, rng, bits, rng.randint(b - 40, b + 40))
        p, _ = fma(fmt, a, bb, 1 << (fmt.width - 1))
        add("cancel_zero", a, bb, p ^ (1 << (fmt.width - 1)))
        add("cancel_zero_neg", a, bb, p)
        add("product_minus_zero", a, bb, 1 << (fmt.width - 1))
        add("product_plus_zero", a, bb, 0)

    # zero operands of either sign
    zeros = [0, 1 << (fmt.width - 1)]
    for _ in range(count // 32):
        add("zero_signs", rng.choice(zeros), rand_float(fmt, rng), rng.choice(zeros))
        add("zero_signs", rng.choice(zeros), rng.choice(zeros), rng.choice(zeros))
        add("zero_product", rng.choice(zeros), rand_float(fmt, rng), rand_float(fmt, rng))
        add("zero_product_sub", rand_float(fmt, rng, b + 100, fmt.exp_max - 1), rng.choice(zeros),
            rng.getrandbits(fmt.frac_w) | (rng.getrandbits(1) << (fmt.width - 1)))

    # subnormal inputs and results
    def subnormal():
        return fmt.pack(rng.getrandbits(1), 0, rng.getrandbits(rng.randint(1, fmt.frac_w)))

    for _ in range(count // 4):
        kind = rng.randrange(5)
        if kind == 0:
            add("subnormal_in", subnormal(), rand_float(fmt, rng), subnormal())
        elif kind == 1:
            ea = rng.randint(1, b)
            eb = rng.randint(1, max(1, b - ea + fmt.frac_w + 2))
            add("subnormal_out", rand_float(fmt, rng, ea, ea), rand_float(fmt, rng, eb, eb),
                subnormal())
        elif kind == 2:
            ea = rng.randint(1, b)
            eb = b - ea + rng.randint(-3, 3) + 1
            add("min_normal", rand_float(fmt, rng, ea, ea),
                rand_float(fmt, rng, max(1, eb), max(1, eb)),
                fmt.pack(rng.getrandbits(1), rng.randint(0, 2), rng.getrandbits(fmt.frac_w)))
        elif kind == 3:
            add("tiny_product", rand_float(fmt, rng, 1, b // 2), rand_float(fmt, rng, 1, b // 2),
                rng.choice([0, 1 << (fmt.width - 1), subnormal(), rand_float(fmt, rng)]))
        else:
            add("subnormal_big", subnormal(), rand_float(fmt, rng, fmt.exp_max - 40),
                rand_float(fmt, rng, 1, 40))

    # overflow and values near the largest finite number
    for _ in range(count // 8):
        ea = rng.randint(b, fmt.exp_max - 1)
        eb = rng.randint(fmt.exp_max - 1 - ea + b - 2, fmt.exp_max - 1)
        eb = min(max(eb, 1), fmt.exp_max - 1)
        c = rng.choice([0, rand_float(fmt, rng, fmt.exp_max - 3), fmt.pack(0, fmt.exp_max - 1,
                                                                            (1 << fmt.frac_w) - 1)])
        add("overflow", rand_float(fmt, rng, ea, ea), rand_float(fmt, rng, eb, eb), c)

    # far exponents in both directions, and c a power of two less a tiny product
    for _ in range(count // 8):
        add("addend_far", rand_float(fmt, rng, 1, b - 10), rand_float(fmt, rng, 1, b - 10),
            rand_float(fmt, rng, b, fmt.exp_max - 1))
        add("product_far", rand_float(fmt, rng, b + 10), rand_float(fmt, rng, b),
            rand_float(fmt, rng, 1, b))
        ec = rng.randint(b - 20, b + 20)
        c = fmt.pack(rng.getrandbits(1), ec, 0)
        sign = (c >> (fmt.width - 1)) ^ 1
        a = rand_float(fmt, rng, ec - fmt.frac_w - rng.randint(1, 8), ec - fmt.frac_w - 1)
        a = (a & ~(1 << (fmt.width - 1))) | (sign << (fmt.width - 1))
        add("pow2_minus_tiny", a, fmt.pack(0, b, rng.getrandbits(fmt.frac_w)), c)

    # skipped operations pass c through, signaling NaNs included
    for _ in range(count // 16):
        add("skip", rng.choice(specials), rand_float(fmt, rng),
            rng.choice(specials + [rng.getrandbits(fmt.width)]), skip=1)
    return cases


def write_lane(path, fmt, cases):
    d = fmt.digits
    with open(path, "w") as f:
        for group, a, bb, c, skip, r, fl in cases:
            f.write(f"{group} {a:0{d}x} {bb:0{d}x} {c:0{d}x} {skip} {r:0{d}x} {fl}\n")


# block products


def bf16_widen(x):
    value = np.array([x], dtype=np.uint16).view(ml_dtypes.bfloat16)
    return int(value.astype(np.float32).view(np.uint32)[0])


def wrap32(x):
    return x & 0xFFFFFFFF


def elem(raw, idx, bits):
    return (raw >> (idx * bits)) & ((1 << bits) - 1)


def pack(elems, bits):
    v = 0
    for i, e in enumerate(elems):
        v |= e << (i * bits)
    return v


DTYPES = {
    "fp64": (64, 64),
    "fp32": (32, 32),
    "bf16": (16, 32),
    "int8": (8, 32),
}


def block_step(dtype, spmv, a_raw, b_raw, kmask, rmask, cmask, sum_in):
    """One block product, C(i,j) chained over kk = 0..3; returns (sum_out, flags)."""
    in_bits, acc_bits = DTYPES[dtype]
    fmt = FP64 if dtype == "fp64" else FP32
    out = [elem(sum_in, e, acc_bits) for e in range(16)]
    flags = 0
    cols = 1 if spmv else 4
    for i in range(4):
        for j in range(cols):
            e = i if spmv else 4 * i + j
            if not (rmask >> i) & 1 or (not spmv and not (cmask >> j) & 1):
                continue
            s = out[e]
            for kk in range(4):
                if not (kmask >> kk) & 1:
                    continue
                a = elem(a_raw, 4 * i + kk, in_bits)
                bb = elem(b_raw, kk if spmv else 4 * kk + j, in_bits)
                if dtype == "int8":
                    sa = a - 256 if a & 0x80 else a
                    sb = bb - 256 if bb & 0x80 else bb
                    s = wrap32(s + sa * sb)
                else:
                    if dtype == "bf16":
                        a, bb = bf16_widen(a), bf16_widen(bb)
                    s, fl = fma(fmt, a, bb, s)
                    flags |= fl
            out[e] = s
    return pack(out, acc_bits), flags


def rand_elem(dtype, rng, style):
    in_bits, _ = DTYPES[dtype]
    if dtype == "int8":
        return rng.getrandbits(8)
    fmt = FP64 if dtype == "fp64" else FP32
    if dtype == "bf16":
        if style == "wild":
            return rng.getrandbits(16)
        return rand_float(FP32, rng, FP32.bias - 6, FP32.bias + 6) >> 16
    if style == "wild":
        pick = rng.randrange(6)
        if pick == 0:
            return rng.getrandbits(in_bits)
        if pick == 1:
            return rng.choice(special_values(fmt, rng))
        if pick == 2:
            return fmt.pack(rng.getrandbits(1), 0, rng.getrandbits(fmt.frac_w))
        if pick == 3:
            return rand_float(fmt, rng, fmt.exp_max - 8)
    return rand_float(fmt, rng, fmt.bias - 6, fmt.bias + 6)


def block_cases(dtype, spmv, seed, chains, length, name):
    """Interleaved chains; each line is one product of one chain."""
    rng = random.Random(seed)
    in_bits, acc_bits = DTYPES[dtype]
    lines = []
    state = {}
    masks = [(k, r, c) for k in range(16) for r in range(1, 16) for c in range(1, 16)]
    for step in range(length):
        for ch in range(chains):
            wild = rng.random() < 0.15
            style = "wild" if wild else "plain"
            elems_a = [rand_elem(dtype, rng, style) for _ in range(16)]
            elems_b = [rand_elem(dtype, rng, style) for _ in range(16)]
            if step == 0:
                if rng.random() < 0.5:
                    sum_in = 0
                else:
                    sum_in = pack([rand_elem("fp64" if acc_bits == 64 else "fp32", rng, "plain")
                                   if dtype != "int8" else rng.getrandbits(32)
                                   for _ in range(16)], acc_bits)
            else:
                sum_in = state[ch]
            if spmv:
                sum_in &= (1 << (4 * acc_bits)) - 1
            if rng.random() < 0.3:
                kmask, rmask, cmask = rng.choice(masks)
            else:
                kmask, rmask, cmask = 15, 15, 15
            a_raw = pack(elems_a, in_bits)
            b_raw = pack(elems_b, in_bits)
            if spmv:
                b_raw &= (1 << (4 * in_bits)) - 1
            out, flags = block_step(dtype, spmv, a_raw, b_raw, kmask, rmask, cmask, sum_in)
            if spmv:
                out &= (1 << (4 * acc_bits)) - 1
            lines.append((name, ch, 1 if step > 0 else 0, kmask, rmask, cmask, a_raw, b_raw,
                          sum_in, out, flags))
            state[ch] = out
    return lines


def mask_sweep(dtype, spmv, seed, name):
    """Every kmask, rmask and cmask pattern at least once, with sNaN padding elements."""
    rng = random.Random(seed)
    in_bits, acc_bits = DTYPES[dtype]
    fmt = FP64 if dtype == "fp64" else FP32
    snan = {"fp64": 0x7FF0000000000001, "fp32": 0x7F800001, "bf16": 0xFF81, "int8": 0x80}[dtype]
    lines = []
    for pattern in range(16):
        for ch in range(2):
            kmask, rmask, cmask = pattern, (pattern + 7 * ch) % 16, (pattern * 5 + 3 * ch) % 16
            elems_a = [rand_elem(dtype, rng, "plain") for _ in range(16)]
            elems_b = [rand_elem(dtype, rng, "plain") for _ in range(16)]
            # padding elements hold signaling NaNs, which must never reach a flag
            for i in range(4):
                for kk in range(4):
                    if not (rmask >> i) & 1 or not (kmask >> kk) & 1:
                        elems_a[4 * i + kk] = snan
            for kk in range(4):
                for j in range(4):
                    if not (kmask >> kk) & 1 or not (cmask >> j) & 1:
                        elems_b[4 * kk + j] = snan
            sum_in = pack([rng.getrandbits(acc_bits) if dtype == "int8" else
                           rand_float(fmt, rng, fmt.bias - 4, fmt.bias + 4)
                           for _ in range(16)], acc_bits)
            a_raw = pack(elems_a, in_bits)
            b_raw = pack(elems_b, in_bits)
            if spmv:
                b_raw &= (1 << (4 * in_bits)) - 1
                sum_in &= (1 << (4 * acc_bits)) - 1
            out, flags = block_step(dtype, spmv, a_raw, b_raw, kmask, rmask, cmask, sum_in)
            if spmv:
                out &= (1 << (4 * acc_bits)) - 1
            lines.append((name, ch, 0, kmask, rmask, cmask, a_raw, b_raw, sum_in, out, flags))
    return lines


def write_block(path, dtype, spmv, lines):
    in_bits, acc_bits = DTYPES[dtype]
    da = 4 * in_bits
    db = in_bits if spmv else da
    ds = acc_bits if spmv else 4 * acc_bits
    with open(path, "w") as f:
        for name, ch, cont, kmask, rmask, cmask, a, bb, s, out, flags in lines:
            f.write(f"{name} {ch} {cont} {kmask:x} {rmask:x} {cmask:x} {a:0{da}x} {bb:0{db}x} "
                    f"{s:0{ds}x} {out:0{ds}x} {flags}\n")


def spgemm_cases(dtype, seed, groups):
    """Group loads, stationary B jobs per unit and the final C blocks."""
    rng = random.Random(seed)
    in_bits, acc_bits = DTYPES[dtype]
    lines = []
    store = {}
    flags = 0
    for g in range(groups):
        buf = g % 2
        nslots = rng.randint(1, 16)
        slots = []
        for slot in range(nslots):
            row = rng.randrange(8)
            rmask = 15 if rng.random() < 0.7 else rng.randrange(1, 16)
            style = "wild" if rng.random() < 0.1 else "plain"
            a = pack([rand_elem(dtype, rng, style) for _ in range(16)], in_bits)
            slots.append((row, rmask, a))
            lines.append(f"grp {buf} {slot} {row} {rmask:x} {int(slot == nslots - 1)} "
                         f"{a:0{4 * in_bits}x}")
        for unit in range(4):
            cols = rng.sample(range(4), rng.randint(0, 3))
            jobs = []
            for c in cols:
                col = unit + 4 * c
                members = rng.getrandbits(nslots) if rng.random() < 0.9 else 0
                kmask = 15 if rng.random() < 0.7 else rng.randrange(16)
                cmask = 15 if rng.random() < 0.7 else rng.randrange(1, 16)
                style = "wild" if rng.random() < 0.1 else "plain"
                b = pack([rand_elem(dtype, rng, style) for _ in range(16)], in_bits)
                jobs.append([col, members, kmask, cmask, b])
            if not jobs:
                jobs.append([unit, 0, 15, 15, 0])
            for n, (col, members, kmask, cmask, b) in enumerate(jobs):
                done = int(n == len(jobs) - 1)
                lines.append(f"job {unit} {buf} {kmask:x} {cmask:x} {col} {members:x} {done} "
                             f"{b:0{4 * in_bits}x}")
                for slot in range(nslots):
                    if (members >> slot) & 1:
                        row, rmask, a = slots[slot]
                        key = (row, col)
                        out, fl = block_step(dtype, False, a, b, kmask, rmask, cmask,
                                             store.get(key, 0))
                        store[key] = out
                        flags |= fl
    for (row, col), v in sorted(store.items()):
        lines.append(f"fin {row} {col} {v:0{4 * acc_bits}x}")
    lines.append(f"flags {flags}")
    return lines


BLOCK_SETS = [
    # file, dtype, spmv, seed, chains, length
    ("block_fp32", "fp32", 0, 101, 16, 8),
    ("block_bf16", "bf16", 0, 102, 16, 6),
    ("block_int8", "int8", 0, 103, 16, 6),
    ("block_fp64", "fp64", 0, 104, 6, 8),
    ("spmv_fp32", "fp32", 1, 105, 16, 8),
    ("spmv_bf16", "bf16", 1, 106, 16, 6),
    ("spmv_int8", "int8", 1, 107, 16, 6),
    ("spmv_fp64", "fp64", 1, 108, 16, 8),
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases/arith")
    parser.add_argument("--scale", type=int, default=1, help="multiplies the lane vector count")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    write_lane(out / "fma_fp32.txt", FP32, lane_cases(FP32, 11, 3000 * args.scale))
    write_lane(out / "fma_fp64.txt", FP64, lane_cases(FP64, 12, 2400 * args.scale))

    for name, dtype, spmv, seed, chains, length in BLOCK_SETS:
        lines = block_cases(dtype, spmv, seed, chains, length, "chain")
        lines += mask_sweep(dtype, spmv, seed + 1000, "masks")
        write_block(out / f"{name}.txt", dtype, spmv, lines)

    for dtype, seed in (("fp32", 201), ("fp64", 202), ("bf16", 203), ("int8", 204)):
        with open(out / f"spgemm_{dtype}.txt", "w") as f:
            f.write("\n".join(spgemm_cases(dtype, seed, 12)) + "\n")


if __name__ == "__main__":
    main()
