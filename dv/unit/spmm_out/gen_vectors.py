#!/usr/bin/env python3
"""Cases for the SPMM output unit testbench, finished with the reference model's arithmetic."""

import argparse
import pathlib
import random
import struct
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from irz_numeric import Arith, FP32, FP64, BF16, INT8  # noqa: E402

BEAT = 64

F32_SPECIALS = [0x7F800000, 0xFF800000, 0x7FC00001, 0x7F800001, 0x00000001, 0x80000000, 0x7F7FFFFF,
                0x00000000, 0x3F800000]
F64_SPECIALS = [0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000001, 0x7FF0000000000001,
                0x0000000000000001, 0x8000000000000000, 0x7FEFFFFFFFFFFFFF, 0, 0x3FF0000000000000]


def random_element(rng, dtype, special):
    if dtype == INT8:
        return rng.getrandbits(32)
    if special and rng.random() < 0.3:
        return rng.choice(F64_SPECIALS if dtype == FP64 else F32_SPECIALS)
    if dtype == FP64:
        sign = rng.getrandbits(1)
        exp = rng.randint(1023 - 20, 1023 + 20)
        return (sign << 63) | (exp << 52) | rng.getrandbits(52)
    sign = rng.getrandbits(1)
    exp = rng.randint(127 - 20, 127 + 20)
    return (sign << 31) | (exp << 23) | rng.getrandbits(23)


def encode(dtype, value):
    if dtype == INT8:
        return value & 0xFFFFFFFF
    if dtype == FP64:
        return struct.unpack("<Q", struct.pack("<d", value))[0]
    return struct.unpack("<I", struct.pack("<f", value))[0]


def make_case(name, dtype, m, n, ldc, base, alpha, beta, seed, special=False, old_kind="random"):
    rng = random.Random(seed)
    arith = Arith(dtype)
    o = 8 if dtype == FP64 else 4
    w = 8 * o
    mb, nb = (m + 3) // 4, (n + 3) // 4
    alpha_bits = encode(dtype, alpha)
    beta_bits = encode(dtype, beta)
    a = arith.from_bits(alpha_bits)
    b = arith.from_bits(beta_bits)

    # image: every beat touched by a row of C and one guard beat each side
    image = {}
    for i in range(m):
        start = base + o * i * ldc
        first = (start // BEAT) - 1
        last = (start + o * n - 1) // BEAT + 1
        for beat in range(first, last + 1):
            if beat not in image:
                if old_kind == "nan" and dtype != INT8:
                    fill = 0x7FF8000000000001 if dtype == FP64 else 0x7FC00001
                    data = b"".join(fill.to_bytes(o, "little") for _ in range(BEAT // o))
                else:
                    data = bytes(rng.getrandbits(8) for _ in range(BEAT))
                image[beat] = bytearray(data)
    expected = {beat: bytearray(data) for beat, data in image.items()}

    def read(addr):
        return int.from_bytes(bytes(image[(addr + k) // BEAT][(addr + k) % BEAT]
                                    for k in range(o)), "little")

    def write(addr, value):
        for k, byte in enumerate(value.to_bytes(o, "little")):
            expected[(addr + k) // BEAT][(addr + k) % BEAT] = byte

    blocks = []
    for row in range(mb):
        for col in range(nb):
            sums = [random_element(rng, dtype, special) for _ in range(16)]
            blocks.append((row, col, sums))
            for ii in range(4):
                for c in range(4):
                    i, j = 4 * row + ii, 4 * col + c
                    if i >= m or j >= n:
                        continue
                    addr = base + o * (i * ldc + j)
                    s = arith.from_bits(sums[4 * ii + c])
                    y = arith.finish(a, s, b, lambda addr=addr: arith.from_bits(read(addr)))
                    write(addr, arith.bits(y))
    invalid, overflow = arith.collect_flags()

    lines = ["case %s %d %d %d %d %x %x %x %d %d" % (name, dtype, m, n, ldc, base, alpha_bits,
                                                     beta_bits, int(invalid), int(overflow))]
    for beat in sorted(image):
        lines.append("init %x %0128x" % (beat * BEAT, int.from_bytes(bytes(image[beat]), "little")))
    for beat in sorted(expected):
        lines.append("exp %x %0128x" % (beat * BEAT,
                                        int.from_bytes(bytes(expected[beat]), "little")))
    for row, col, sums in blocks:
        value = 0
        for e, bits in enumerate(sums):
            value |= bits << (w * e)
        lines.append("blk %d %d %0256x" % (row, col, value))
    return "\n".join(lines) + "\n"


def cases():
    high = 0xFFFF_FF00_0000_0000
    yield make_case("fp32_beta0", FP32, 9, 13, 13, 0x1000, 0.75, 0.0, 1)
    yield make_case("fp32_beta", FP32, 10, 21, 27, 0x20000, 0.75, -1.5, 2)
    yield make_case("fp32_negzero_beta", FP32, 6, 7, 9, 0x3000, -1.25, -0.0, 3, old_kind="nan")
    yield make_case("fp64_beta0", FP64, 7, 11, 11, 0x4000, 0.5, 0.0, 4)
    yield make_case("fp64_beta", FP64, 9, 13, 17, 0x8000, 0.5, 1.5, 5)
    yield make_case("bf16_beta", BF16, 6, 130, 131, 0x40000, 2.5, -0.25, 6)
    yield make_case("int8_beta", INT8, 11, 9, 14, 0x10000, -3, 7, 7)
    yield make_case("int8_beta0", INT8, 5, 18, 18, 0x12000, 0x7FFFFFFF, 0, 8)
    yield make_case("fp32_special", FP32, 8, 12, 15, 0x14000, 1.0, 3.0, 9, special=True)
    yield make_case("fp64_special", FP64, 8, 12, 13, 0x18000, 1.0, 3.0, 10, special=True)
    yield make_case("fp32_special_beta0", FP32, 5, 9, 9, 0x1C000, 3.0e38, 0.0, 11, special=True)
    yield make_case("fp32_narrow", FP32, 13, 3, 3, 0x24000, 1.5, 2.0, 12)
    yield make_case("fp64_one", FP64, 1, 1, 1, 0x26000, -2.0, 0.5, 13)
    yield make_case("fp64_far_rows", FP64, 9, 5, 0x7FFFFFF3, high, 1.25, -1.0, 14)
    yield make_case("int8_far_rows", INT8, 6, 7, 0x40000001, high + 0x40, 5, -2, 15)
    yield make_case("fp32_rate", FP32, 16, 256, 256, 0x100000, 1.5, 0.0, 16)
    yield make_case("fp32_rate_beta", FP32, 16, 256, 256, 0x200000, 1.5, 0.5, 17)
    yield make_case("fp32_rate_odd", FP32, 16, 250, 263, 0x300000, 1.5, 0.0, 18)
    yield make_case("fp64_rate", FP64, 16, 128, 128, 0x400000, 1.5, 0.0, 19)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases/spmm_out")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for text in cases():
        name = text.split()[1]
        header = "written by dv/unit/spmm_out/gen_vectors.py from the reference model, do not edit\n"
        (out / (name + ".txt")).write_text(header + text)


if __name__ == "__main__":
    main()
