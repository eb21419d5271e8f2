#!/usr/bin/env python3
"""Memory images for the vector unit testbench.

Each case is run through the transaction-level model (dv/model), which gives the expected memory,
result and flags. Files are written at fixed seeds into dv/tests/cases/vec.
"""

import argparse
import pathlib
import random
import sys

import ml_dtypes
import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from irz_memory import BEAT, Memory, beats_of  # noqa: E402
from irz_model import ALL_OPCODES, AXPY, DOT, OK, Descriptor, Engine  # noqa: E402
from irz_numeric import BF16, FP32, FP64, INT8, in_bytes, out_bytes  # noqa: E402

# filler for bytes past the end of a vector: a signaling NaN of the element size, so a
# result or flag that depends on them shows up
FILL = {8: 0x7FF0000000000001, 4: 0x7F800001, 2: 0x7F81, 1: 0x5A}


def random_bits(rng, dtype, count, special):
    if dtype == INT8:
        return [rng.randrange(256) for _ in range(count)]
    if dtype == FP64:
        values = np.array([rng.uniform(-4, 4) * 2.0 ** rng.randint(-20, 20) for _ in range(count)],
                          dtype=np.float64).view(np.uint64)
        bits = [int(v) for v in values]
        pool = [0x7FF8000000000000, 0x7FF0000000000005, 0x7FF0000000000000, 0xFFF0000000000000,
                0x0000000000000003, 0x800FFFFFFFFFFFFF, 0x7FEFFFFFFFFFFFFF, 0x8000000000000000, 0]
    elif dtype == FP32:
        values = np.array([rng.uniform(-4, 4) * 2.0 ** rng.randint(-20, 20) for _ in range(count)],
                          dtype=np.float32).view(np.uint32)
        bits = [int(v) for v in values]
        pool = [0x7FC00000, 0x7F800005, 0x7F800000, 0xFF800000, 0x00000003, 0x807FFFFF,
                0x7F7FFFFF, 0x80000000, 0]
    else:
        values = np.array([rng.uniform(-4, 4) * 2.0 ** rng.randint(-20, 20) for _ in range(count)],
                          dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
        bits = [int(v) for v in values]
        pool = [0x7FC0, 0x7F85, 0x7F80, 0xFF80, 0x0003, 0x807F, 0x7F7F, 0x8000, 0]
    if special:
        for index in range(count):
            if rng.random() < special:
                bits[index] = rng.choice(pool)
    return bits


def random_output(rng, dtype, count, special):
    if dtype == FP64:
        return random_bits(rng, FP64, count, special)
    if dtype == INT8:
        return [rng.getrandbits(32) for _ in range(count)]
    return random_bits(rng, FP32, count, special)


def random_alpha(rng, dtype, special):
    if dtype == FP64:
        if special and rng.random() < 0.3:
            return rng.choice([0x7FEFFFFFFFFFFFFF, 0x7FF0000000000000, 0])
        return int(np.array(rng.uniform(-3, 3), dtype=np.float64).view(np.uint64))
    if dtype == INT8:
        return rng.getrandbits(32)
    if special and rng.random() < 0.3:
        return rng.choice([0x7F7FFFFF, 0x7F800000, 0])
    return int(np.array(rng.uniform(-3, 3), dtype=np.float32).view(np.uint32))


def put_vector(mem, base, bits, size):
    end = base + size * len(bits)
    last = (end + BEAT - 1) & ~(BEAT - 1)
    for addr in range(end, last, size):
        mem.write(addr, FILL[size].to_bytes(size, "little"))
    for index, value in enumerate(bits):
        mem.write(base + size * index, value.to_bytes(size, "little"))


def make_case(rng, opcode, dtype, m, special):
    e, o = in_bytes(dtype), out_bytes(dtype)
    high = rng.choice([0, 0x7_0000_0000, 0xFFFF_F000_0000_0000])
    # x and y start at different beats of their granules
    x_phase = rng.randrange(4)
    y_phase = (x_phase + 1 + rng.randrange(3)) % 4
    x = high + 0x1000_0000 + 256 * rng.randrange(1 << 12) + 64 * x_phase
    y = high + 0x4000_0000 + 256 * rng.randrange(1 << 12) + 64 * y_phase
    out = high + 0x8000_0000 + 8 * rng.randrange(1 << 10)
    mem = Memory()
    put_vector(mem, x, random_bits(rng, dtype, m, special), e)
    d = Descriptor(opcode=opcode, dtype=dtype, m=m)
    d.x = x
    if opcode == DOT:
        if rng.random() < 0.1:
            # both operands on one array
            y = x
        else:
            put_vector(mem, y, random_bits(rng, dtype, m, special), e)
        d.dot_y = y
        d.result = out
        mem.write(out & ~(BEAT - 1), rng.randbytes(BEAT))
    else:
        put_vector(mem, y, random_output(rng, dtype, m, special), o)
        d.y = y
        d.alpha = random_alpha(rng, dtype, special)
        if dtype != FP64:
            d.alpha |= rng.getrandbits(32) << 32
    # guard beats around the output must stay unchanged
    first, last = (out, out + 8) if opcode == DOT else (y, y + o * m)
    for addr in (first - BEAT, last + BEAT - 1):
        addr &= ~(BEAT - 1)
        if addr not in mem.beats:
            mem.write(addr, rng.randbytes(BEAT))
    before = mem.copy()
    outcome = Engine(ALL_OPCODES).run(d, mem)
    assert outcome.status == OK
    written = [addr for addr in sorted(mem.beats) if mem.beats[addr] != before.beats.get(addr)]
    lines = ["case %d %d %d %x %x %x %x %d %d %x" % (
        opcode, dtype, m, x, d.dot_y if opcode == DOT else d.y, out if opcode == DOT else d.y,
        d.alpha, int(outcome.invalid), int(outcome.overflow), outcome.result)]
    for addr in sorted(before.beats):
        lines.append("mem %x %s" % (addr, bytes(reversed(before.beats[addr])).hex()))
    for addr in written:
        lines.append("exp %x %s" % (addr, bytes(reversed(mem.beats[addr])).hex()))
    lines.append("end")
    return lines


SETS = {
    # name: (opcode, types, lengths, special rate)
    "axpy_fp32": (AXPY, [FP32], [1, 15, 16, 17, 3001], 0.0),
    "axpy_fp64": (AXPY, [FP64], [1, 7, 8, 9, 15, 16, 17, 2503], 0.0),
    "axpy_bf16": (AXPY, [BF16], [1, 15, 16, 17, 31, 32, 33, 2999], 0.0),
    "axpy_int8": (AXPY, [INT8], [1, 15, 16, 17, 63, 64, 65, 3003], 0.0),
    "dot_fp32": (DOT, [FP32], [1, 15, 16, 17, 2001], 0.0),
    "dot_fp64": (DOT, [FP64], [1, 7, 8, 9, 17, 1999], 0.0),
    "dot_bf16": (DOT, [BF16], [1, 15, 16, 17, 31, 33, 2002], 0.0),
    "dot_int8": (DOT, [INT8], [1, 15, 16, 17, 63, 65, 4001], 0.0),
    "special": (None, [FP64, FP32, BF16], [5, 17, 40, 90], 0.15),
    "mixed": (None, [FP64, FP32, BF16, INT8], [3, 20, 77, 300], 0.0),
    "axpy_rate": (AXPY, [FP64, FP32, BF16, INT8], "rate", 0.0),
    "random": (None, [FP64, FP32, BF16, INT8], "random", 0.02),
    "dot_rate": (DOT, [FP64, FP32, BF16, INT8], [1024], 0.0),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "dv" / "tests" / "cases" / "vec"))
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for number, (name, (opcode, types, lengths, special)) in enumerate(sorted(SETS.items())):
        rng = random.Random(args.seed * 1000 + number)
        lines = []
        if lengths == "rate":
            # 512 beats of y in every type
            for dtype in types:
                lines += make_case(rng, opcode, dtype, 512 * BEAT // out_bytes(dtype), special)
        elif lengths == "random":
            for _ in range(48):
                m = rng.choice([rng.randint(1, 40), rng.randint(1, 700)])
                lines += make_case(rng, rng.choice([AXPY, DOT]), rng.choice(types), m, special)
        else:
            for dtype in types:
                for m in lengths:
                    for op in ([opcode] if opcode else [AXPY, DOT]):
                        lines += make_case(rng, op, dtype, m, special)
        header = "written by dv/unit/vec/gen_vectors.py from the reference model, do not edit"
        (out / (name + ".txt")).write_text("\n".join([header] + lines) + "\n")
        print("%s: %d lines" % (name, len(lines)))


if __name__ == "__main__":
    main()
