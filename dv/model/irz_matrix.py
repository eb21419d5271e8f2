from dataclasses import dataclass

import ml_dtypes
import numpy as np
import scipy.sparse

from irz_numeric import BF16, FP32, FP64, INT8, in_numpy

# padding garbage: NaN, signaling NaN, infinity and plain values
PADDING_FP32 = [0x7FC00000, 0x7F800001, 0x7F800000, 0xFF800000, 0x3F800000, 0x4B000000]
PADDING_FP64 = [0x7FF8000000000000, 0x7FF0000000000001, 0x7FF0000000000000,
                0xFFF0000000000000, 0x3FF0000000000000]
PADDING_BF16 = [0x7FC0, 0x7F81, 0x7F80, 0xFF80, 0x3F80]


@dataclass
class Bcsr:
    m: int
    k: int
    dtype: int
    rowptr: np.ndarray
    colidx: np.ndarray
    values: np.ndarray

    @property
    def nnzb(self):
        return len(self.colidx)


@dataclass
class Csr:
    m: int
    k: int
    dtype: int
    rowptr: np.ndarray
    colidx: np.ndarray
    values: np.ndarray

    @property
    def nnz(self):
        return len(self.colidx)


def to_bits(dtype, values):
    values = np.asarray(values)
    if dtype == FP64:
        return values.astype(np.float64).view(np.uint64)
    if dtype == FP32:
        return values.astype(np.float32).view(np.uint32)
    if dtype == BF16:
        return values.astype(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
    return np.clip(np.rint(values), -128, 127).astype(np.int8)


def to_numbers(dtype, raw):
    raw = np.asarray(raw)
    if dtype == FP64:
        return raw.astype(np.uint64).view(np.float64)
    if dtype == FP32:
        return raw.astype(np.uint32).view(np.float32).astype(np.float64)
    if dtype == BF16:
        return raw.astype(np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)
    return raw.astype(np.int8).astype(np.float64)


def random_values(rng, dtype, count):
    if dtype == INT8:
        return rng.integers(-128, 128, count).astype(np.int8)
    return to_bits(dtype, rng.standard_normal(count))


def random_pattern(rng, m, k, density, dtype, values=None):
    matrix = scipy.sparse.random(m, k, density=density, format="coo", random_state=rng,
                                 dtype=np.float64)
    matrix.sum_duplicates()
    raw = random_values(rng, dtype, matrix.nnz) if values is None else values(matrix.nnz)
    return matrix.row.astype(np.int64), matrix.col.astype(np.int64), raw


def banded_pattern(rng, size, diagonals, dtype):
    offsets = list(range(-(diagonals // 2), diagonals - diagonals // 2))
    matrix = scipy.sparse.diags([np.ones(size - abs(o)) for o in offsets], offsets,
                                shape=(size, size), format="coo")
    raw = random_values(rng, dtype, matrix.nnz)
    return matrix.row.astype(np.int64), matrix.col.astype(np.int64), raw


def padding_value(rng, dtype):
    if dtype == FP64:
        return PADDING_FP64[rng.integers(len(PADDING_FP64))]
    if dtype == FP32:
        return PADDING_FP32[rng.integers(len(PADDING_FP32))]
    if dtype == BF16:
        return PADDING_BF16[rng.integers(len(PADDING_BF16))]
    return int(rng.integers(-128, 128))


def to_bcsr(rows, cols, raw, m, k, dtype, rng=None):
    np_type = in_numpy(dtype)
    mb, kb = (m + 3) // 4, (k + 3) // 4
    rows = np.asarray(rows, dtype=np.int64)
    cols = np.asarray(cols, dtype=np.int64)
    keys = (rows // 4) * kb + cols // 4
    unique = np.unique(keys)
    block_rows = unique // kb
    colidx = (unique % kb).astype(np.uint32)
    rowptr = np.zeros(mb + 1, dtype=np.uint64)
    np.add.at(rowptr, block_rows + 1, 1)
    rowptr = np.cumsum(rowptr).astype(np.uint64)
    values = np.zeros((len(unique), 16), dtype=np_type)
    slot = np.searchsorted(unique, keys)
    values[slot, (rows % 4) * 4 + cols % 4] = np.asarray(raw).astype(np_type)

    if rng is not None:
        for index, (block_row, block_col) in enumerate(zip(block_rows, colidx)):
            for position in range(16):
                r, c = divmod(position, 4)
                if 4 * block_row + r >= m or 4 * int(block_col) + c >= k:
                    values[index, position] = padding_value(rng, dtype)
    return Bcsr(m, k, dtype, rowptr, colidx, values.reshape(-1))


def to_csr(rows, cols, raw, m, k, dtype):
    order = np.lexsort((cols, rows))
    rows, cols = np.asarray(rows)[order], np.asarray(cols)[order]
    rowptr = np.zeros(m + 1, dtype=np.uint64)
    np.add.at(rowptr, rows + 1, 1)
    rowptr = np.cumsum(rowptr).astype(np.uint64)
    return Csr(m, k, dtype, rowptr, cols.astype(np.uint32), np.asarray(raw)[order].astype(in_numpy(dtype)))
