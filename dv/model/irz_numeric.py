import ml_dtypes
import numpy as np
import softfloatpy as sf

FP64 = 0
FP32 = 1
BF16 = 2
INT8 = 3
TYPE_NAMES = {FP64: "fp64", FP32: "fp32", BF16: "bf16", INT8: "int8"}

NAN32 = 0x7FC00000
NAN64 = 0x7FF8000000000000
MASK32 = 0xFFFFFFFF

_FLAG_INVALID = int(sf.ExceptionFlag.INVALID)
_FLAG_OVERFLOW = int(sf.ExceptionFlag.OVERFLOW)


def in_bytes(dtype):
    return {FP64: 8, FP32: 4, BF16: 2, INT8: 1}[dtype]


def out_bytes(dtype):
    return 8 if dtype == FP64 else 4


def in_numpy(dtype):
    return {FP64: np.uint64, FP32: np.uint32, BF16: np.uint16, INT8: np.int8}[dtype]


def wrap32(value):
    value &= MASK32
    return value - (1 << 32) if value & 0x80000000 else value


class Arith:
    def __init__(self, dtype):
        self.dtype = dtype
        self.integer = dtype == INT8
        if dtype == FP64:
            self.width = 8
            self.cls = sf.Float64
            self.fma = sf.f64_mul_add
            self.mul = sf.f64_mul
            self.nan = NAN64
        else:
            self.width = 4
            self.cls = sf.Float32
            self.fma = sf.f32_mul_add
            self.mul = sf.f32_mul
            self.nan = NAN32
        self.invalid = False
        self.overflow = False
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        sf.set_exception_flags(0)

    # conversions

    def from_bits(self, bits):
        if self.integer:
            return wrap32(bits)
        return self.cls.from_bytes(int(bits).to_bytes(self.width, "big"))

    def load_inputs(self, raw):
        if self.integer:
            return [int(v) for v in raw]
        if self.dtype == BF16:
            wide = raw.view(ml_dtypes.bfloat16).astype(np.float32).view(np.uint32)
            return [self.cls.from_bytes(int(v).to_bytes(4, "big")) for v in wide]
        return [self.cls.from_bytes(int(v).to_bytes(self.width, "big")) for v in raw]

    def load_outputs(self, raw):
        if self.integer:
            return [wrap32(int(v)) for v in raw]
        return [self.cls.from_bytes(int(v).to_bytes(self.width, "big")) for v in raw]

    def bits(self, value):
        if self.integer:
            return value & MASK32
        if value.is_nan():
            return self.nan
        return int.from_bytes(value.to_bytes(), "big")

    def zero(self):
        return 0 if self.integer else self.cls.from_bytes(bytes(self.width))

    def neg_zero(self):
        return self.cls.from_bytes(bytes([0x80]) + bytes(self.width - 1))

    def is_zero(self, value):
        if self.integer:
            return value == 0
        return (self.bits(value) & ~(1 << (8 * self.width - 1))) == 0

    # operations

    def step(self, a, b, s):
        if self.integer:
            return wrap32(s + a * b)
        return self.fma(a, b, s)

    def chain(self, pairs):
        if self.integer:
            total = 0
            for a, b in pairs:
                total += a * b
            return wrap32(total)
        s = self.zero()
        fma = self.fma
        for a, b in pairs:
            s = fma(a, b, s)
        return s

    def finish(self, alpha, s, beta, y_old_fn):
        # y_old_fn is called only when beta is not zero, so y is never read otherwise
        if self.integer:
            if beta == 0:
                return wrap32(alpha * s)
            return wrap32(alpha * s + beta * y_old_fn())
        if self.is_zero(beta):
            return self.fma(alpha, s, self.neg_zero())
        scaled = self.mul(beta, y_old_fn())
        return self.fma(alpha, s, scaled)

    def collect_flags(self):
        if self.integer:
            return False, False
        flags = int(sf.get_exception_flags())
        self.invalid = bool(flags & _FLAG_INVALID)
        self.overflow = bool(flags & _FLAG_OVERFLOW)
        return self.invalid, self.overflow


def scalar_bits(dtype, word64):
    if dtype == FP64:
        return word64
    return word64 & MASK32


def encode_scalar(dtype, value):
    if dtype == FP64:
        return int(np.array(value, dtype=np.float64).view(np.uint64))
    if dtype == INT8:
        return int(value) & MASK32
    return int(np.array(value, dtype=np.float32).view(np.uint32))
