import hashlib
import os

import numpy as np
import scipy.sparse

from gen_cases import (TYPES, out_numpy, place_bcsr, place_vector, random_matrix, scalars, single,
                       y_initial)
from irz_case import FULL, Case
from irz_matrix import Bcsr, random_pattern, random_values, to_bcsr, to_csr, to_numbers
from irz_memory import BEAT
from irz_model import (ABORTED, ALL_OPCODES, AXPY, BAD_COLIDX, BAD_DESCRIPTOR, BAD_ROWPTR,
                       CONVERT, DOT, FLAG_TO_CSR, OK, OVERFLOW, READ_ERROR, SPGEMM, SPMM, SPMV,
                       SYMBOLIC, Descriptor, Engine, Outcome, ceil4, descriptor_faults,
                       operand_arrays, output_regions)
from irz_numeric import (BF16, FP32, FP64, INT8, MASK32, TYPE_NAMES, encode_scalar, in_bytes,
                         in_numpy, out_bytes)

GRANULE = 256
UNIT = {FP64: 2.0 ** -53, FP32: 2.0 ** -24, BF16: 2.0 ** -24}
TINY = {FP64: 2.0 ** -1074, FP32: 2.0 ** -149, BF16: 2.0 ** -149}
LARGEST = {FP64: float(np.finfo(np.float64).max), FP32: float(np.finfo(np.float32).max),
           BF16: float(np.finfo(np.float32).max)}
NEG_ZERO = {FP64: 1 << 63, FP32: 1 << 31, BF16: 1 << 15, INT8: 0}
PAYLOAD_NAN = {FP64: 0x7FF8000000000123, FP32: 0x7FC00123, BF16: 0x7FC3, INT8: -1}
SIGNAL_NAN = {FP64: 0x7FF0000000000001, FP32: 0x7F800001, BF16: 0x7F81}
INFINITY = {FP64: 0x7FF0000000000000, FP32: 0x7F800000, BF16: 0x7F80}
NEG_INFINITY = {FP64: 0xFFF0000000000000, FP32: 0xFF800000, BF16: 0xFF80}
SUBNORMAL = {FP64: 0x0000000000000003, FP32: 0x00000003, BF16: 0x0003}
HUGE = {FP64: 0x7FE0000000000000, FP32: 0x7F000000, BF16: 0x7F00}

# vectors that are only started and then aborted live in memory nobody listed
SPARSE_X = 0x0000_3000_0000_0000
SPARSE_Y = 0x0000_5000_0000_0000


MODEL_DIR = os.path.dirname(os.path.abspath(__file__))


def command_case(name, seed):
    return Case(name, seed, build=ALL_OPCODES)


def source_stamp(name):
    digest = hashlib.sha1(name.encode())
    for file in sorted(os.listdir(MODEL_DIR)):
        if file.endswith(".py"):
            with open(os.path.join(MODEL_DIR, file), "rb") as handle:
                digest.update(handle.read())
    return digest.hexdigest()


class LazyCase:
    # a large case is built again only when its folder was written from other model sources,
    # because building it takes minutes

    def __init__(self, name, maker):
        self.name = name
        self.maker = maker

    def write(self, root):
        path = os.path.join(root, self.name)
        stamp = os.path.join(path, "stamp.txt")
        key = source_stamp(self.name)
        if os.path.exists(stamp):
            with open(stamp) as handle:
                if handle.read().strip() == key:
                    return path
        case = self.maker()
        assert case.name == self.name, (case.name, self.name)
        case.write(root)
        with open(stamp, "w") as handle:
            handle.write(key + "\n")
        return path


def lazy(name, maker):
    return lambda: LazyCase(name, maker)


def record_of(case, q=0, index=0):
    return case.records[q][index][0]


def status_of(case, q=0, index=0):
    return record_of(case, q, index)[1] >> 16 & 0xF


def count_of(case, q=0, index=0):
    words = record_of(case, q, index)
    return words[2] | words[3] << 32


def phase_addr(case, size, phase):
    addr = case.alloc(size + GRANULE, BEAT)
    addr += (BEAT * phase - addr) % GRANULE
    case.cursor = max(case.cursor, addr + size)
    return addr


def place_at(case, data, phase=0, shift=0):
    # shift moves the array off the beat start by bytes of garbage
    data = bytes(data)
    addr = phase_addr(case, len(data) + shift, phase)
    case.garbage(addr, shift)
    case.put(addr + shift, data)
    end = addr + shift + len(data)
    case.garbage(end, (-end) % BEAT)
    return addr + shift


def output_at(case, size, initial=None, phase=0, shift=0):
    case.cursor += BEAT
    addr = phase_addr(case, size + shift + BEAT, phase) + shift
    first = (addr & ~(BEAT - 1)) - BEAT
    last = (addr + size + BEAT - 1) // BEAT * BEAT + BEAT
    case.garbage(first, last - first)
    if initial is not None:
        case.put(addr, initial)
    case.guard(addr, size)
    case.cursor = max(case.cursor, last + BEAT)
    return addr


def sparse_output(case, base, size):
    # only the beats at each end of a large region are listed and checked
    end = base + size
    last = end & ~(BEAT - 1)
    for beat in (base - BEAT, last, last + BEAT):
        case.garbage(beat, BEAT)
        case.checked.add(beat)
    if end > last:
        case.undefined.append((last, end - last))
    return base


def raw_bytes(dtype, raw, kind="in"):
    np_type = in_numpy(dtype) if kind == "in" else out_numpy(dtype)
    return np.asarray(raw).astype(np.dtype(np_type).newbyteorder("<")).tobytes()


def expect_ok(case, statuses=(OK,), q=0):
    got = [w[1] >> 16 & 0xF for w, _ in case.records[q]]
    assert all(s in statuses for s in got), (case.name, got)


def strict_result(case):
    # a DOT that fails has result 0, so the result words stay under the full mask
    for records in case.records.values():
        for words, masks in records:
            if words[1] >> 20 & 0xF == DOT:
                masks[4] = masks[5] = FULL


def single_error(case, desc):
    outcome = Engine(ALL_OPCODES).run(desc, case.model.copy())
    assert len(outcome.errors) == 1, (case.name, outcome.errors)
    return outcome


# scipy and numpy references

def gamma(n, u):
    return n * u / (1 - n * u)


def out_values(dtype, raw):
    with np.errstate(invalid="ignore"):
        return output_numbers(dtype, np.asarray(raw))


def output_numbers(dtype, raw):
    if dtype == FP64:
        return raw.astype(np.uint64).view(np.float64)
    if dtype == INT8:
        return raw.astype(np.uint32).view(np.int32).astype(np.int64)
    return raw.astype(np.uint32).view(np.float32).astype(np.float64)


def wrap(values):
    return ((np.asarray(values, dtype=object) + 2 ** 31) % 2 ** 32 - 2 ** 31).astype(np.int64)


def agree(name, dtype, got, exact, magnitude, n):
    # the bound of an n-term chain plus that of the float64 reference, with an absolute term for
    # subnormal results; a result that overflows passes when the exact value is near the limit
    got = np.asarray(got, dtype=np.float64).ravel()
    exact = np.asarray(exact, dtype=np.float64).ravel()
    magnitude = np.asarray(magnitude, dtype=np.float64).ravel()
    with np.errstate(invalid="ignore", over="ignore"):
        bound = (gamma(n, UNIT[dtype]) + gamma(n, 2.0 ** -53)) * magnitude + 2 * n * TINY[dtype]
        finite = np.isfinite(exact)
        ok = np.isnan(exact) & np.isnan(got)
        ok |= np.isinf(exact) & (got == exact)
        ok |= finite & np.isfinite(got) & (np.abs(got - exact) <= bound)
        ok |= (finite & np.isinf(got) & (np.abs(exact) + bound >= LARGEST[dtype])
               & (np.sign(got) == np.sign(exact)))
    if not np.all(ok):
        index = int(np.flatnonzero(~ok)[0])
        raise AssertionError("%s: scipy disagrees at %d, got %r, reference %r, bound %r"
                             % (name, index, got[index], exact[index], bound[index]))


def inputs(case, dtype, addr, count):
    with np.errstate(invalid="ignore"):
        return to_numbers(dtype, case.init.read_array(addr, count, in_numpy(dtype)))


def scalar_value(dtype, bits):
    if dtype == FP64:
        return float(np.array([bits], dtype=np.uint64).view(np.float64)[0])
    if dtype == INT8:
        return int(np.array([bits & MASK32], dtype=np.uint32).view(np.int32)[0])
    return float(np.array([bits & MASK32], dtype=np.uint32).view(np.float32)[0])


def scipy_dot(case, d, q=0, index=0):
    x = inputs(case, d.dtype, d.x, d.m)
    y = inputs(case, d.dtype, d.dot_y, d.m)
    raw = int(case.model.read_array(d.result, 1, np.uint64)[0])
    if d.dtype == INT8:
        exact = int(np.dot(x.astype(np.int64), y.astype(np.int64)))
        assert raw == exact & MASK32, (case.name, raw, exact)
        return
    if d.dtype != FP64:
        assert raw >> 32 == 0, (case.name, "high word of the result")
        raw &= MASK32
    got = out_values(d.dtype, [raw])
    with np.errstate(invalid="ignore", over="ignore"):
        exact = np.dot(x, y)
        magnitude = np.dot(np.abs(x), np.abs(y))
    agree(case.name, d.dtype, got, [exact], [magnitude], d.m)


def scipy_axpy(case, d, q=0, index=0):
    x = inputs(case, d.dtype, d.x, d.m)
    old = out_values(d.dtype, case.init.read_array(d.y, d.m, out_numpy(d.dtype)))
    got = out_values(d.dtype, case.model.read_array(d.y, d.m, out_numpy(d.dtype)))
    alpha = scalar_value(d.dtype, d.alpha)
    if d.dtype == INT8:
        exact = wrap(alpha * x.astype(np.int64) + old)
        assert np.array_equal(got, exact), case.name
        return
    with np.errstate(invalid="ignore", over="ignore"):
        agree(case.name, d.dtype, got, alpha * x + old, np.abs(alpha * x) + np.abs(old), 1)


def dense_bcsr(mem, d, rows, cols):
    mb, kb = ceil4(rows), ceil4(cols)
    rowptr = mem.read_array(d.a_rowptr, mb + 1, np.uint64).astype(np.int64)
    nnzb = int(rowptr[-1])
    colidx = mem.read_array(d.a_colidx, nnzb, np.uint32).astype(np.int64)
    with np.errstate(invalid="ignore"):
        values = to_numbers(d.dtype, mem.read_array(d.a_values, 16 * nnzb, in_numpy(d.dtype)))
    matrix = scipy.sparse.bsr_matrix((values.reshape(-1, 4, 4), colidx, rowptr),
                                     shape=(4 * mb, 4 * kb))
    return matrix.tocsr()[:rows, :cols]


def scipy_spmm(case, d, q=0, index=0):
    a = dense_bcsr(case.init, d, d.m, d.k)
    b = inputs(case, d.dtype, d.dense_b, (d.k - 1) * d.ldb + d.n)
    b = np.concatenate([b, np.zeros(d.k * d.ldb - len(b))]).reshape(d.k, d.ldb)[:, :d.n]
    span = (d.m - 1) * d.ldc + d.n
    o_type = out_numpy(d.dtype)

    def rows_of(mem):
        raw = mem.read_array(d.dense_c, span, o_type)
        raw = np.concatenate([raw, np.zeros(d.m * d.ldc - span, dtype=o_type)])
        return out_values(d.dtype, raw.reshape(d.m, d.ldc)[:, :d.n])

    got, old = rows_of(case.model), rows_of(case.init)
    alpha, beta = scalar_value(d.dtype, d.alpha), scalar_value(d.dtype, d.beta)
    if d.dtype == INT8:
        exact = a.astype(np.int64) @ b.astype(np.int64)
        exact = wrap(alpha * exact + (beta * old if beta else 0))
        assert np.array_equal(got, exact), case.name
        return
    blocks = np.diff(case.init.read_array(d.a_rowptr, ceil4(d.m) + 1, np.uint64).astype(np.int64))
    chain = 4 * max(int(blocks.max(initial=0)), 1) + 2
    with np.errstate(invalid="ignore", over="ignore"):
        exact = alpha * (a @ b)
        magnitude = abs(alpha) * (abs(a) @ np.abs(b))
        if beta != 0:
            exact = exact + beta * old
            magnitude = magnitude + abs(beta) * np.abs(old)
    agree(case.name, d.dtype, got, exact, magnitude, chain)


def bits_of(dtype, raw):
    return np.asarray(raw).astype(in_numpy(dtype)).view(
        {FP64: np.uint64, FP32: np.uint32, BF16: np.uint16, INT8: np.uint8}[dtype])


def scipy_to_bcsr(case, d, q=0, index=0):
    # stored entries are numbered from 1, so the blocks scipy builds name their sources
    m, k, dtype = d.m, d.k, d.dtype
    mb, kb = ceil4(m), ceil4(k)
    rowptr = case.init.read_array(d.a_rowptr, m + 1, np.uint64).astype(np.int64)
    nnz = int(rowptr[-1])
    colidx = case.init.read_array(d.a_colidx, nnz, np.uint32).astype(np.int64)
    source = bits_of(dtype, case.init.read_array(d.a_values, nnz, in_numpy(dtype)))

    # block columns are renumbered densely so that k near 2^31 stays small for scipy
    used = np.unique(colidx // 4)
    dense_cols = 4 * np.searchsorted(used, colidx // 4) + colidx % 4
    padded = np.concatenate([rowptr, np.full(4 * mb - m, rowptr[-1], dtype=np.int64)])
    numbered = scipy.sparse.csr_matrix((np.arange(1, nnz + 1, dtype=np.int64), dense_cols, padded),
                                       shape=(4 * mb, 4 * max(len(used), 1)))
    blocks = numbered.tobsr(blocksize=(4, 4))
    blocks.sort_indices()
    count = len(blocks.indices) if nnz else 0
    assert count_of(case, q, index) == count, (case.name, count_of(case, q, index), count)
    got_ptr = case.model.read_array(d.c_rowptr, mb + 1, np.uint64).astype(np.int64)
    expected_ptr = blocks.indptr if nnz else np.zeros(mb + 1, dtype=np.int64)
    assert np.array_equal(got_ptr, expected_ptr), (case.name, "rowptr")
    written = min(count, d.cap)
    if written:
        got_idx = case.model.read_array(d.c_colidx, written, np.uint32).astype(np.int64)
        assert np.array_equal(got_idx, used[blocks.indices[:written]]), (case.name, "colidx")
        got_val = bits_of(dtype, case.model.read_array(d.c_values, 16 * written, in_numpy(dtype)))
        names = blocks.data[:written].reshape(-1)
        expected = np.where(names > 0, source[np.maximum(names - 1, 0)], 0).astype(got_val.dtype)
        assert np.array_equal(got_val, expected), (case.name, "values")


def scipy_to_csr(case, d, q=0, index=0):
    m, k, dtype = d.m, d.k, d.dtype
    mb, kb = ceil4(m), ceil4(k)
    rowptr = case.init.read_array(d.a_rowptr, mb + 1, np.uint64).astype(np.int64)
    nnzb = int(rowptr[-1])
    colidx = case.init.read_array(d.a_colidx, nnzb, np.uint32).astype(np.int64)
    source = bits_of(dtype, case.init.read_array(d.a_values, 16 * nnzb, in_numpy(dtype)))
    used = np.unique(colidx)
    numbered = scipy.sparse.bsr_matrix(
        (np.arange(1, 16 * nnzb + 1, dtype=np.int64).reshape(-1, 4, 4),
         np.searchsorted(used, colidx), rowptr),
        shape=(4 * mb, 4 * max(len(used), 1))).tocsr()[:m].tocoo()
    numbered.col = 4 * used[numbered.col // 4] + numbered.col % 4 if nnzb else numbered.col
    inside = numbered.col < k
    numbered = scipy.sparse.coo_matrix((numbered.data[inside], (numbered.row[inside],
                                                                numbered.col[inside])),
                                       shape=(m, k))
    names = numbered.data - 1
    sign_free = {FP64: 0x7FFFFFFFFFFFFFFF, FP32: 0x7FFFFFFF, BF16: 0x7FFF, INT8: 0xFF}[dtype]
    keep = (source[names].astype(np.uint64) & np.uint64(sign_free)) != 0
    rows = numbered.row[keep].astype(np.int64)
    cols = numbered.col[keep].astype(np.int64)
    names = names[keep]
    order = np.lexsort((cols, rows))
    rows, cols, names = rows[order], cols[order], names[order]
    count = len(rows)
    assert count_of(case, q, index) == count, (case.name, count_of(case, q, index), count)
    expected_ptr = np.concatenate([[0], np.cumsum(np.bincount(rows, minlength=m))])
    got_ptr = case.model.read_array(d.c_rowptr, m + 1, np.uint64).astype(np.int64)
    assert np.array_equal(got_ptr, expected_ptr), (case.name, "rowptr")
    written = min(count, d.cap)
    if written:
        got_idx = case.model.read_array(d.c_colidx, written, np.uint32).astype(np.int64)
        assert np.array_equal(got_idx, cols[:written]), (case.name, "colidx")
        got_val = bits_of(dtype, case.model.read_array(d.c_values, written, in_numpy(dtype)))
        assert np.array_equal(got_val, source[names[:written]]), (case.name, "values")


def cross_check(case, d, q=0, index=0):
    if status_of(case, q, index) not in (OK, OVERFLOW):
        return case
    if d.opcode == DOT:
        check = scipy_dot
    elif d.opcode == AXPY:
        check = scipy_axpy
    elif d.opcode == SPMM:
        check = scipy_spmm
    elif d.flags & FLAG_TO_CSR:
        check = scipy_to_csr
    else:
        check = scipy_to_bcsr
    check(case, d, q, index)
    return case


def run_single(case, d, statuses=(OK,)):
    single(case, d)
    strict_result(case)
    expect_ok(case, statuses)
    return cross_check(case, d)


# convert

def with_zeros(rng, dtype, raw):
    # stored zeros of both signs
    raw = raw.copy()
    if len(raw):
        raw[::5] = 0
        if dtype != INT8:
            raw[2::9] = NEG_ZERO[dtype]
    return raw


def csr_matrix(rng, dtype, m, k, density, zeros=True):
    rows, cols, raw = random_pattern(rng, m, k, density, dtype)
    if zeros:
        raw = with_zeros(rng, dtype, raw)
    return to_csr(rows, cols, raw, m, k, dtype), (rows, cols, raw)


def bcsr_blocks(csr):
    rows = np.repeat(np.arange(csr.m), np.diff(csr.rowptr.astype(np.int64)))
    keys = set(zip((rows // 4).tolist(), (csr.colidx.astype(np.int64) // 4).tolist()))
    return len(keys)


def to_bcsr_desc(case, csr, cap, shift=False):
    e = in_bytes(csr.dtype)
    d = Descriptor(opcode=CONVERT, dtype=csr.dtype, m=csr.m, k=csr.k, a_nnz=csr.nnz, cap=cap)
    d.a_rowptr = place_at(case, csr.rowptr.astype("<u8").tobytes(), shift=8 * shift)
    d.a_colidx = place_at(case, csr.colidx.astype("<u4").tobytes(), phase=1, shift=4 * shift)
    d.a_values = place_at(case, raw_bytes(csr.dtype, csr.values), phase=2, shift=e * shift)
    d.c_rowptr = output_at(case, 8 * (ceil4(csr.m) + 1), shift=8 * shift)
    d.c_colidx = output_at(case, 4 * cap, phase=3, shift=4 * shift)
    d.c_values = output_at(case, 16 * e * cap, phase=1)
    return d


def convert_values(rng, dtype, matrix):
    # zeros of both signs, a NaN with payload and a whole block of zeros inside the matrix
    values = matrix.values.reshape(-1, 16)
    inside = []
    for p in range(matrix.nnzb):
        block_row = int(np.searchsorted(matrix.rowptr.astype(np.int64), p, side="right")) - 1
        for position in range(16):
            r, c = divmod(position, 4)
            if 4 * block_row + r < matrix.m and 4 * int(matrix.colidx[p]) + c < matrix.k:
                inside.append((p, position))
    if not inside:
        return matrix
    picks = rng.permutation(len(inside))
    for number, index in enumerate(picks[:max(3, len(inside) // 6)]):
        p, position = inside[index]
        values[p, position] = [0, NEG_ZERO[dtype], PAYLOAD_NAN[dtype]][number % 3]
    if matrix.nnzb > 2:
        values[matrix.nnzb // 2] = 0
        values[matrix.nnzb // 2, 5] = NEG_ZERO[dtype]
    return matrix


def nonzero_count(matrix):
    dtype = matrix.dtype
    sign_free = {FP64: 0x7FFFFFFFFFFFFFFF, FP32: 0x7FFFFFFF, BF16: 0x7FFF, INT8: 0xFF}[dtype]
    bits = bits_of(dtype, matrix.values).reshape(-1, 16).astype(np.uint64)
    rowptr = matrix.rowptr.astype(np.int64)
    total = 0
    for row in range(len(rowptr) - 1):
        for p in range(rowptr[row], rowptr[row + 1]):
            for position in range(16):
                r, c = divmod(position, 4)
                inside = 4 * row + r < matrix.m and 4 * int(matrix.colidx[p]) + c < matrix.k
                if inside and int(bits[p, position]) & sign_free:
                    total += 1
    return total


def to_csr_desc(case, matrix, cap, shift=False):
    e = in_bytes(matrix.dtype)
    d = Descriptor(opcode=CONVERT, dtype=matrix.dtype, flags=FLAG_TO_CSR, m=matrix.m, k=matrix.k,
                   a_nnz=matrix.nnzb, cap=cap)
    d.a_rowptr = place_at(case, matrix.rowptr.astype("<u8").tobytes(), phase=3, shift=8 * shift)
    d.a_colidx = place_at(case, matrix.colidx.astype("<u4").tobytes(), phase=2, shift=4 * shift)
    d.a_values = place_at(case, raw_bytes(matrix.dtype, matrix.values), phase=1)
    d.c_rowptr = output_at(case, 8 * (matrix.m + 1), phase=1, shift=8 * shift)
    d.c_colidx = output_at(case, 4 * cap, phase=2, shift=4 * shift)
    d.c_values = output_at(case, e * cap, phase=3, shift=(3 * e) * shift)
    return d


def case_to_bcsr(dtype, m, k, density, seed, label="", cap_delta=None, shift=False):
    name = "convert_csr_bcsr4_%s_%dx%d%s" % (TYPE_NAMES[dtype], m, k, label)
    case = command_case(name, seed)
    csr, _ = csr_matrix(case.rng, dtype, m, k, density)
    count = bcsr_blocks(csr)
    cap = count + 5 if cap_delta is None else max(count + cap_delta, 0)
    d = to_bcsr_desc(case, csr, cap, shift)
    case.notes.append("%d stored entries, %d blocks, cap %d" % (csr.nnz, count, cap))
    return run_single(case, d, (OK, OVERFLOW) if cap < count else (OK,))


def case_to_csr(dtype, m, k, density, seed, label="", cap_delta=None, shift=False):
    name = "convert_bcsr4_csr_%s_%dx%d%s" % (TYPE_NAMES[dtype], m, k, label)
    case = command_case(name, seed)
    matrix = convert_values(case.rng, dtype, random_matrix(case, dtype, m, k, density))
    count = nonzero_count(matrix)
    cap = count + 5 if cap_delta is None else max(count + cap_delta, 0)
    d = to_csr_desc(case, matrix, cap, shift)
    case.notes.append("%d blocks, %d elements kept, cap %d" % (matrix.nnzb, count, cap))
    return run_single(case, d, (OK, OVERFLOW) if cap < count else (OK,))


def case_convert_empty_rows(dtype, to_csr_direction, seed):
    # block rows 0 and 5 are empty, and so are rows 6, 8 to 10, 14, 17 and 25 of the others
    direction = "bcsr4_csr" if to_csr_direction else "csr_bcsr4"
    case = command_case("convert_%s_%s_empty_rows" % (direction, TYPE_NAMES[dtype]), seed)
    rng = case.rng
    m, k = 27, 22
    rows = [4, 4, 5, 7, 7, 11, 12, 13, 15, 16, 18, 19, 24, 26]
    cols = [0, 21, 3, 8, 9, 4, 17, 2, 20, 5, 6, 1, 13, 14]
    raw = random_values(rng, dtype, len(rows))
    if to_csr_direction:
        matrix = to_bcsr(rows, cols, raw, m, k, dtype, rng=rng)
        return run_single(case, to_csr_desc(case, matrix, nonzero_count(matrix)))
    csr = to_csr(rows, cols, raw, m, k, dtype)
    return run_single(case, to_bcsr_desc(case, csr, bcsr_blocks(csr)))


def case_convert_no_entries(dtype, to_csr_direction, seed):
    direction = "bcsr4_csr" if to_csr_direction else "csr_bcsr4"
    case = command_case("convert_%s_%s_no_entries" % (direction, TYPE_NAMES[dtype]), seed)
    m, k = 13, 9
    if to_csr_direction:
        matrix = Bcsr(m, k, dtype, np.zeros(ceil4(m) + 1, dtype=np.uint64),
                      np.zeros(0, dtype=np.uint32), np.zeros(0, dtype=in_numpy(dtype)))
        return run_single(case, to_csr_desc(case, matrix, 4))
    empty = np.zeros(0, dtype=np.int64)
    csr = to_csr(empty, empty, np.zeros(0, dtype=in_numpy(dtype)), m, k, dtype)
    return run_single(case, to_bcsr_desc(case, csr, 2))


def case_convert_all_zero_blocks(dtype, seed):
    # every stored element is +0 or -0, so the CSR output is empty while row pointers are written
    case = command_case("convert_bcsr4_csr_%s_zero_blocks" % TYPE_NAMES[dtype], seed)
    rng = case.rng
    matrix = random_matrix(case, dtype, 10, 11, 0.4)
    values = matrix.values.reshape(-1, 16)
    for p in range(matrix.nnzb):
        values[p] = [NEG_ZERO[dtype] if rng.random() < 0.5 else 0 for _ in range(16)]
    matrix.values = values.reshape(-1)
    return run_single(case, to_csr_desc(case, matrix, 3))


def high_csr(rng, dtype, m, k):
    columns = sorted({k - 1, k - 2, k - 4, k - 5, k - 1000, 0, 3, 1 << 20})
    rows, cols = [], []
    for i in range(m):
        for col in rng.choice(columns, 4, replace=False):
            rows.append(i)
            cols.append(int(col))
    return rows, cols, random_values(rng, dtype, len(rows))


def case_convert_high_index(dtype, k, to_csr_direction, seed):
    direction = "bcsr4_csr" if to_csr_direction else "csr_bcsr4"
    case = command_case("convert_%s_%s_high_k%x" % (direction, TYPE_NAMES[dtype], k), seed)
    m = 6
    rows, cols, raw = high_csr(case.rng, dtype, m, k)
    if to_csr_direction:
        matrix = to_bcsr(rows, cols, raw, m, k, dtype, rng=case.rng)
        return run_single(case, to_csr_desc(case, matrix, nonzero_count(matrix) + 2))
    csr = to_csr(rows, cols, raw, m, k, dtype)
    return run_single(case, to_bcsr_desc(case, csr, bcsr_blocks(csr), shift=True))


def case_convert_cap(dtype, to_csr_direction, variant, seed):
    delta = {"exact": 0, "short1": -1, "zero": None}[variant]
    label = "_cap_%s" % variant
    if to_csr_direction:
        case = command_case("convert_bcsr4_csr_%s%s" % (TYPE_NAMES[dtype], label), seed)
        matrix = convert_values(case.rng, dtype, random_matrix(case, dtype, 21, 26, 0.3))
        count = nonzero_count(matrix)
        cap = 0 if delta is None else count + delta
        d = to_csr_desc(case, matrix, cap, shift=True)
    else:
        case = command_case("convert_csr_bcsr4_%s%s" % (TYPE_NAMES[dtype], label), seed)
        csr, _ = csr_matrix(case.rng, dtype, 26, 21, 0.15)
        count = bcsr_blocks(csr)
        cap = 0 if delta is None else count + delta
        d = to_bcsr_desc(case, csr, cap)
    run_single(case, d, (OK,) if cap >= count else (OVERFLOW,))
    assert count_of(case) == count
    case.notes.append("output of %d, cap %d" % (count, cap))
    return case


def fault_matrix(case, dtype, to_csr_direction):
    # the first and last rows always hold entries, so each fault breaks exactly one rule
    rng = case.rng
    m, k = 22, 30
    rows, cols, _ = random_pattern(rng, m, k, 0.3 if to_csr_direction else 0.2, dtype)
    pairs = set(zip(rows.tolist(), cols.tolist())) | {(0, 1), (0, 9), (m - 1, 2), (m - 1, 20)}
    rows = np.array([r for r, _ in sorted(pairs)])
    cols = np.array([c for _, c in sorted(pairs)])
    raw = with_zeros(rng, dtype, random_values(rng, dtype, len(rows)))
    if to_csr_direction:
        matrix = to_bcsr(rows, cols, raw, m, k, dtype, rng=rng)
        return matrix, matrix.rowptr, matrix.colidx, ceil4(k)
    csr = to_csr(rows, cols, raw, m, k, dtype)
    return csr, csr.rowptr, csr.colidx, k


def staircase_matrix(case, dtype, to_csr_direction):
    # columns rise across rows, so a row pointer that drops merges rows without an index error
    rng = case.rng
    if to_csr_direction:
        m, k = 22, 30
        blocks = [(0, 0), (0, 1), (1, 2), (2, 3), (2, 4), (3, 5), (4, 6), (5, 7)]
        rows, cols = [], []
        for block_row, block_col in blocks:
            for r in range(4):
                if 4 * block_row + r < m and 4 * block_col + r < k:
                    rows.append(4 * block_row + r)
                    cols.append(4 * block_col + r)
        matrix = to_bcsr(rows, cols, random_values(rng, dtype, len(rows)), m, k, dtype, rng=rng)
        return matrix, matrix.rowptr, matrix.colidx, ceil4(k)
    m, k = 22, 30
    rows = [0, 0] + list(range(1, m))
    cols = [0, 1] + [i + 1 for i in range(1, m)]
    csr = to_csr(rows, cols, random_values(rng, dtype, len(rows)), m, k, dtype)
    return csr, csr.rowptr, csr.colidx, k


def longest_row(rowptr, start=1):
    spans = np.diff(rowptr.astype(np.int64))
    return start + int(np.argmax(spans[start:-1]))


def case_convert_fault(dtype, to_csr_direction, fault, seed):
    direction = "bcsr4_csr" if to_csr_direction else "csr_bcsr4"
    case = command_case("convert_%s_%s_bad_%s" % (direction, TYPE_NAMES[dtype], fault), seed)
    if fault == "rowptr_decrease":
        matrix, rowptr, colidx, limit = staircase_matrix(case, dtype, to_csr_direction)
    else:
        matrix, rowptr, colidx, limit = fault_matrix(case, dtype, to_csr_direction)
    nnz = len(colidx)
    row = longest_row(rowptr)
    start = int(rowptr[row])
    assert fault == "rowptr_decrease" or int(rowptr[row + 1]) - start >= 3, case.name
    if fault == "rowptr_first":
        rowptr[0] = 1
    elif fault == "rowptr_decrease":
        rowptr[3] = rowptr[2] - 1
    elif fault == "rowptr_last":
        rowptr[-1] = nnz - 1
    elif fault == "colidx_range":
        colidx[int(rowptr[row + 1]) - 1] = limit
    elif fault == "colidx_order":
        colidx[start], colidx[start + 1] = colidx[start + 1], colidx[start]
    elif fault == "colidx_repeat":
        colidx[start + 2] = colidx[start + 1]
    if to_csr_direction:
        d = to_csr_desc(case, matrix, 16 * nnz)
    else:
        d = to_bcsr_desc(case, matrix, bcsr_blocks_safe(matrix))
    d.a_nnz = nnz
    outcome = single_error(case, d)
    expected = BAD_ROWPTR if fault.startswith("rowptr") else BAD_COLIDX
    assert outcome.status == expected, (case.name, outcome.status)
    case.notes.append("expected error %d at %x" % (outcome.status, outcome.err_addr))
    single(case, d)
    return case


def bcsr_blocks_safe(csr):
    return 4 * ceil4(csr.m) * ceil4(csr.k)


def case_convert_read_error(dtype, to_csr_direction, seed):
    direction = "bcsr4_csr" if to_csr_direction else "csr_bcsr4"
    case = command_case("convert_%s_%s_read_error" % (direction, TYPE_NAMES[dtype]), seed)
    if to_csr_direction:
        matrix = random_matrix(case, dtype, 60, 70, 0.3)
        d = to_csr_desc(case, matrix, nonzero_count(matrix))
        bad = d.a_values + BEAT * (len(matrix.values) * in_bytes(dtype) // BEAT // 2)
    else:
        csr, _ = csr_matrix(case.rng, dtype, 70, 60, 0.3)
        d = to_bcsr_desc(case, csr, bcsr_blocks(csr))
        bad = (d.a_colidx + 4 * csr.nnz // 2) & ~(BEAT - 1)
    case.bad_reads.add(bad)
    case.line("rd_err %x" % bad)
    single(case, d)
    assert status_of(case) == READ_ERROR
    return case


def case_convert_abort(dtype, to_csr_direction, seed):
    # a long conversion is aborted once running, then a short one on the same queue completes
    direction = "bcsr4_csr" if to_csr_direction else "csr_bcsr4"
    case = command_case("convert_%s_%s_abort" % (direction, TYPE_NAMES[dtype]), seed)
    q = 3
    case.cpl(q, 16)
    case.enable(q)
    if to_csr_direction:
        rows, cols, raw = random_pattern(case.rng, 1200, 1200, 0.005, dtype)
        matrix = to_bcsr(rows, cols, raw, 1200, 1200, dtype)
        big = to_csr_desc(case, matrix, 4096)
    else:
        csr, _ = csr_matrix(case.rng, dtype, 3000, 3000, 0.005)
        big = to_bcsr_desc(case, csr, 2048)
    big.tag = 0xAB01
    case.post(q, big)
    case.line("delay 1200")
    case.abort(q, running=True)
    case.wait_records(q)
    small, _ = csr_matrix(case.rng, dtype, 9, 14, 0.4)
    follow = to_bcsr_desc(case, small, bcsr_blocks(small))
    follow.tag = 0xAB02
    case.post(q, follow)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    assert [w[1] >> 16 & 0xF for w, _ in case.records[q]] == [ABORTED, OK]
    return cross_check(case, follow, q, 1)


# dot and axpy

def special_vector(rng, dtype, length, kind):
    raw = random_values(rng, dtype, length)
    if dtype == INT8:
        return raw
    picks = {"nan": [PAYLOAD_NAN[dtype]], "snan": [SIGNAL_NAN[dtype]],
             "inf": [INFINITY[dtype]], "infs": [INFINITY[dtype], NEG_INFINITY[dtype]],
             "subnormal": [SUBNORMAL[dtype]], "huge": [HUGE[dtype]], "zero_inf": [INFINITY[dtype]]}
    if kind == "subnormal":
        raw[:] = SUBNORMAL[dtype]
        raw[::3] = NEG_ZERO[dtype] | SUBNORMAL[dtype]
        raw[::7] = 0x0001 if dtype == BF16 else 1
        return raw
    if kind == "huge":
        raw[:] = HUGE[dtype]
        return raw
    values = picks[kind]
    for offset, value in enumerate(values):
        raw[min(length - 1, length // 3 + offset)] = value
    return raw


def vector_desc(case, opcode, dtype, x_raw, y_raw, phases=(0, 0), same=False, alpha=None):
    x = place_at(case, raw_bytes(dtype, x_raw), phase=phases[0])
    d = Descriptor(opcode=opcode, dtype=dtype, m=len(x_raw)).set(x=x)
    if opcode == DOT:
        d.dot_y = x if same else place_at(case, raw_bytes(dtype, y_raw), phase=phases[1])
        d.result = output_at(case, 8, shift=8 * int(case.rng.integers(0, 8)))
    else:
        d.y = output_at(case, len(x_raw) * out_bytes(dtype), raw_bytes(dtype, y_raw, "out"),
                        phase=phases[1])
        d.alpha = alpha
    return d


def old_y(case, dtype, length):
    raw = np.frombuffer(y_initial(case, dtype, length, "random"), dtype=out_numpy(dtype))
    return raw.copy()


def default_alpha(dtype):
    return encode_scalar(dtype, -5 if dtype == INT8 else -0.625)


def case_dot(dtype, length, seed, label="", phases=(0, 0), same=False, kind=None):
    case = command_case("dot_%s_%d%s" % (TYPE_NAMES[dtype], length, label), seed)
    rng = case.rng
    x = special_vector(rng, dtype, length, kind) if kind else random_values(rng, dtype, length)
    y = random_values(rng, dtype, length)
    if kind in ("huge", "subnormal"):
        y = special_vector(rng, dtype, length, kind)
    if kind == "zero_inf":
        y[length // 3] = 0
    d = vector_desc(case, DOT, dtype, x, y, phases, same)
    return run_single(case, d)


def case_axpy(dtype, length, seed, label="", phases=(0, 0), kind=None, alpha=None):
    case = command_case("axpy_%s_%d%s" % (TYPE_NAMES[dtype], length, label), seed)
    rng = case.rng
    x = special_vector(rng, dtype, length, kind) if kind else random_values(rng, dtype, length)
    y = old_y(case, dtype, length)
    if kind == "huge":
        y[:] = {FP64: 0x7FEFFFFFFFFFFFFF, FP32: 0x7F7FFFFF, BF16: 0x7F7FFFFF}[dtype]
        alpha = encode_scalar(dtype, 2.0)
    if kind == "subnormal":
        y[:] = 1 if dtype != FP64 else 5
        y[1::2] = (1 << 31 if dtype != FP64 else 1 << 63) | 2
    if kind == "zero_inf":
        x[length // 2] = INFINITY[dtype]
        alpha = encode_scalar(dtype, 0.0)
    if kind == "infs":
        y[length // 3] = 0x7F800000 if dtype != FP64 else 0x7FF0000000000000
    d = vector_desc(case, AXPY, dtype, x, y, phases, alpha=default_alpha(dtype) if alpha is None
                    else alpha)
    return run_single(case, d)


WRAP_LENGTH = (1 << 17) + 3
DOT_WRAP = "dot_int8_%d_wrap" % WRAP_LENGTH


def case_dot_wrap(seed):
    # 131,075 products of -128 and -128 pass 2^31 and wrap
    case = command_case(DOT_WRAP, seed)
    x = np.full(WRAP_LENGTH, -128, dtype=np.int8)
    x[::1000] = 127
    d = vector_desc(case, DOT, INT8, x, x, same=True)
    run_single(case, d)
    assert record_of(case)[4] >> 31 == 1, "no wrap"
    position = case.script.index("wait_idle")
    case.script.insert(position, "perf_rate %s %d" % (case.name, WRAP_LENGTH))
    return case


def case_vector_read_error(opcode, dtype, seed):
    name = "%s_%s_read_error" % ("dot" if opcode == DOT else "axpy", TYPE_NAMES[dtype])
    case = command_case(name, seed)
    length = 3000
    x = random_values(case.rng, dtype, length)
    y = random_values(case.rng, dtype, length) if opcode == DOT else old_y(case, dtype, length)
    d = vector_desc(case, opcode, dtype, x, y, (1, 2), alpha=default_alpha(dtype))
    base = d.dot_y if opcode == DOT else d.y
    size = length * (in_bytes(dtype) if opcode == DOT else out_bytes(dtype))
    bad = base + (size // 2) // BEAT * BEAT
    case.bad_reads.add(bad)
    case.line("rd_err %x" % bad)
    single(case, d)
    strict_result(case)
    assert status_of(case) == READ_ERROR
    return case


def case_vector_abort(opcode, dtype, seed):
    # zero vectors in unlisted memory, aborted after a while, then a short command completes
    name = "%s_%s_abort" % ("dot" if opcode == DOT else "axpy", TYPE_NAMES[dtype])
    case = command_case(name, seed)
    q = 6
    case.cpl(q, 16)
    case.enable(q)
    length = 1000000
    d = Descriptor(opcode=opcode, dtype=dtype, m=length, tag=0xAB10).set(x=SPARSE_X)
    if opcode == DOT:
        d.dot_y = SPARSE_Y
        d.result = output_at(case, 8)
    else:
        d.y = sparse_output(case, SPARSE_Y, length * out_bytes(dtype))
        d.alpha = default_alpha(dtype)
    case.line("post %x " % q + " ".join("%08x" % w for w in d.words()))
    case.regions += [(d.result, 8)] if opcode == DOT else [(d.y, length * out_bytes(dtype))]
    seq = case.queues.queues[q].seq
    case.queues.queues[q].seq += 1
    case.line("delay 2500")
    case.line("abort %x" % q)
    if opcode == DOT:
        case.undefined.append((d.result, 8))
    case.expect(case.queues._complete(q, seq, d, Outcome(status=ABORTED)))
    case.wait_records(q)
    x = random_values(case.rng, dtype, 17)
    follow = vector_desc(case, opcode, dtype, x, random_values(case.rng, dtype, 17)
                         if opcode == DOT else old_y(case, dtype, 17), alpha=default_alpha(dtype))
    follow.tag = 0xAB11
    case.post(q, follow)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    strict_result(case)
    assert [w[1] >> 16 & 0xF for w, _ in case.records[q]] == [ABORTED, OK]
    return cross_check(case, follow, q, 1)


def case_vector_huge_length(opcode, dtype, length, seed):
    # only the beats next to each end of y exist; the command is aborted long before it gets there
    name = "%s_%s_len%x_abort" % ("dot" if opcode == DOT else "axpy", TYPE_NAMES[dtype], length)
    case = command_case(name, seed)
    q = 9
    case.cpl(q, 16)
    case.enable(q)
    d = Descriptor(opcode=opcode, dtype=dtype, m=length, tag=0x7FFF).set(x=SPARSE_X)
    for beat in (SPARSE_X, SPARSE_X + BEAT * 1000):
        case.put(beat, raw_bytes(dtype, random_values(case.rng, dtype, BEAT // in_bytes(dtype))))
    if opcode == DOT:
        d.dot_y = SPARSE_X + 0x40
        d.result = output_at(case, 8)
    else:
        size = length * out_bytes(dtype)
        d.y = sparse_output(case, SPARSE_Y, size)
        d.alpha = default_alpha(dtype)
        case.regions.append((SPARSE_Y, size))
    assert not descriptor_faults(d, ALL_OPCODES), name
    case.line("post %x " % q + " ".join("%08x" % w for w in d.words()))
    seq = case.queues.queues[q].seq
    case.queues.queues[q].seq += 1
    case.line("delay 3000")
    case.line("abort %x" % q)
    done = case.queues._complete(q, seq, d, Outcome(status=ABORTED))
    if opcode == DOT:
        case.undefined.append((d.result, 8))
    case.expect(done)
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    case.notes.append("m = %d, aborted 3,000 cycles after the doorbell" % length)
    return case


# spmm

def spmm_desc(case, matrix, ncols, ldb, ldc, alpha, beta, c_kind="random", b_phase=0,
              c_phase=0, b_raw=None):
    dtype = matrix.dtype
    o = out_bytes(dtype)
    if b_raw is None:
        b_raw = random_values(case.rng, dtype, (matrix.k - 1) * ldb + ncols)
    dense_b = place_at(case, raw_bytes(dtype, b_raw), phase=b_phase)
    span = (matrix.m - 1) * ldc + ncols
    dense_c = output_at(case, span * o, y_initial(case, dtype, span, c_kind), phase=c_phase)
    d = Descriptor(opcode=SPMM, dtype=dtype, m=matrix.m, k=matrix.k, n=ncols, ldb=ldb, ldc=ldc)
    d.a_rowptr, d.a_colidx, d.a_values = place_bcsr(case, matrix)
    d.a_nnz = matrix.nnzb
    return d.set(dense_b=dense_b, dense_c=dense_c, alpha=alpha, beta=beta)


def spmm_scalars(dtype, alpha, beta):
    if dtype == INT8:
        return scalars(dtype, int(alpha * 4), int(beta * 2))
    return scalars(dtype, alpha, beta)


def case_spmm(dtype, m, k, ncols, ldb, ldc, seed, alpha=1.5, beta=-0.5, density=0.3, label="",
              phases=(0, 0)):
    name = "spmm_%s_%dx%d_n%d_ldb%d_ldc%d%s" % (TYPE_NAMES[dtype], m, k, ncols, ldb, ldc, label)
    case = command_case(name, seed)
    matrix = random_matrix(case, dtype, m, k, density)
    alpha_bits, beta_bits = spmm_scalars(dtype, alpha, beta)
    c_kind = "nan" if beta == 0 else "random"
    d = spmm_desc(case, matrix, ncols, ldb, ldc, alpha_bits, beta_bits, c_kind, *phases)
    return run_single(case, d)


def case_spmm_empty_rows(dtype, seed):
    case = command_case("spmm_%s_empty_rows" % TYPE_NAMES[dtype], seed)
    rng = case.rng
    rows = [4, 5, 6, 13, 19, 19, 26]
    cols = [2, 9, 17, 0, 3, 16, 11]
    matrix = to_bcsr(rows, cols, random_values(rng, dtype, len(rows)), 27, 18, dtype, rng=rng)
    alpha, beta = spmm_scalars(dtype, -2.0, 0.75)
    return run_single(case, spmm_desc(case, matrix, 37, 40, 41, alpha, beta))


def case_spmm_example(seed):
    # SPMM q=3 type=bf16 a=bcsr4@A b=dense@B ncols=128 c=dense@C
    case = command_case("spmm_bf16_example_n128", seed)
    matrix = random_matrix(case, BF16, 64, 96, 0.05)
    alpha, beta = scalars(BF16, 1.0, 0.0)
    d = spmm_desc(case, matrix, 128, 128, 128, alpha, beta, "nan")
    q = 3
    case.cpl(q, 16)
    case.enable(q)
    case.post(q, d)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    expect_ok(case, q=q)
    return cross_check(case, d, q)


def case_spmm_read_error(dtype, seed):
    case = command_case("spmm_%s_read_error_b" % TYPE_NAMES[dtype], seed)
    matrix = random_matrix(case, dtype, 17, 30, 0.3)
    alpha, beta = spmm_scalars(dtype, 1.0, 0.0)
    ncols, ldb = 200, 203
    d = spmm_desc(case, matrix, ncols, ldb, ncols, alpha, beta, "nan")
    kcol = 4 * int(matrix.colidx[matrix.nnzb // 2]) + 1
    if kcol >= matrix.k:
        kcol -= 1
    bad = (d.dense_b + in_bytes(dtype) * (kcol * ldb + ncols // 2)) & ~(BEAT - 1)
    case.bad_reads.add(bad)
    case.line("rd_err %x" % bad)
    single(case, d)
    assert status_of(case) == READ_ERROR
    return case


def case_spmm_abort(dtype, seed):
    # B in unlisted memory reads as zero; the command is aborted once running
    case = command_case("spmm_%s_abort" % TYPE_NAMES[dtype], seed)
    q = 12
    case.cpl(q, 16)
    case.enable(q)
    matrix = random_matrix(case, dtype, 64, 64, 0.5)
    ncols = 2048
    alpha, beta = spmm_scalars(dtype, 1.0, 0.0)
    d = Descriptor(opcode=SPMM, dtype=dtype, tag=0xAB20, m=64, k=64, n=ncols, ldb=ncols, ldc=ncols)
    d.a_rowptr, d.a_colidx, d.a_values = place_bcsr(case, matrix)
    d.a_nnz = matrix.nnzb
    size = ((64 - 1) * ncols + ncols) * out_bytes(dtype)
    d.set(dense_b=SPARSE_X, dense_c=sparse_output(case, SPARSE_Y, size), alpha=alpha, beta=beta)
    assert not descriptor_faults(d, ALL_OPCODES)
    case.line("post %x " % q + " ".join("%08x" % w for w in d.words()))
    case.regions.append((SPARSE_Y, size))
    seq = case.queues.queues[q].seq
    case.queues.queues[q].seq += 1
    case.line("delay 3000")
    case.line("abort %x" % q)
    case.expect(case.queues._complete(q, seq, d, Outcome(status=ABORTED)))
    case.wait_records(q)
    small = random_matrix(case, dtype, 5, 6, 0.5)
    follow = spmm_desc(case, small, 9, 9, 11, *spmm_scalars(dtype, 1.0, 1.0))
    follow.tag = 0xAB21
    case.post(q, follow)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    assert [w[1] >> 16 & 0xF for w, _ in case.records[q]] == [ABORTED, OK]
    return cross_check(case, follow, q, 1)


# performance

PERF_CONVERT = {FP32: "convert_perf_fp32_8192", FP64: "convert_perf_fp64_8192"}
PERF_DOT = "dot_perf_fp32_%d" % ((1 << 20) + 3)


def case_convert_perf(dtype):
    # same generator and seed as the SPMV performance case, so the pattern is the same matrix;
    # row pointers and indices are checked whole, values in the first and last 256 blocks
    name = PERF_CONVERT[dtype]
    case = command_case(name, 8192)
    rows, cols, raw = random_pattern(case.rng, 8192, 8192, 0.005, dtype)
    csr = to_csr(rows, cols, raw, 8192, 8192, dtype)
    blocks = bcsr_blocks(csr)
    e = in_bytes(dtype)
    d = Descriptor(opcode=CONVERT, dtype=dtype, m=8192, k=8192, a_nnz=csr.nnz, cap=blocks)
    d.a_rowptr = place_at(case, csr.rowptr.astype("<u8").tobytes())
    d.a_colidx = place_at(case, csr.colidx.astype("<u4").tobytes(), phase=1)
    d.a_values = place_at(case, raw_bytes(dtype, csr.values), phase=2)
    d.c_rowptr = output_at(case, 8 * (ceil4(csr.m) + 1))
    d.c_colidx = output_at(case, 4 * blocks, phase=3)
    size = 16 * e * blocks
    d.c_values = sparse_output(case, case.alloc(size + BEAT), size)
    sample = 256 * 16 * e
    case.checked.update(range(d.c_values, d.c_values + sample, BEAT))
    case.checked.update(range(d.c_values + size - sample, d.c_values + size, BEAT))
    d.tag = 0xC0DE
    q = 0
    case.cpl(q, 16)
    case.post(q, d)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    target = " 1.0" if dtype == FP32 else ""
    case.line("perf_rate %s %d%s" % (name, csr.nnz, target))
    case.wait_idle()
    case.total(q)
    expect_ok(case)
    cross_check(case, d)
    case.notes.append("%d nonzeros, %d blocks" % (csr.nnz, blocks))
    return case


def case_dot_perf():
    case = command_case(PERF_DOT, 1 << 20)
    length = (1 << 20) + 3
    rng = case.rng
    d = vector_desc(case, DOT, FP32, random_values(rng, FP32, length),
                    random_values(rng, FP32, length), (0, 1))
    q = 0
    case.cpl(q, 16)
    case.post(q, d)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.line("perf_rate %s %d" % (PERF_DOT, length))
    case.wait_idle()
    case.total(q)
    expect_ok(case)
    return cross_check(case, d)


def big_axpy_name(dtype):
    return "axpy_%s_%d" % (TYPE_NAMES[dtype], BIG)


def case_big_axpy(dtype, seed, perf=False):
    case = case_axpy(dtype, BIG, seed, phases=(1, 0))
    if perf:
        # the rate is reported without a requirement
        position = case.script.index("wait_idle")
        case.script.insert(position, "perf_rate %s %d" % (case.name, BIG))
    return case


def perf_cases():
    yield lazy(PERF_CONVERT[FP32], lambda: case_convert_perf(FP32))
    yield lazy(PERF_CONVERT[FP64], lambda: case_convert_perf(FP64))
    yield lazy(PERF_DOT, case_dot_perf)
    for dtype in (FP64, FP32, BF16):
        yield lazy(big_axpy_name(dtype), lambda dtype=dtype: case_big_axpy(dtype, 2460 + dtype, True))
    yield lazy(DOT_WRAP, lambda: case_dot_wrap(2701))


# case lists

BIG = (1 << 20) + 3


def convert_cases():
    for dtype in TYPES:
        yield lambda dtype=dtype: case_to_bcsr(dtype, 37, 29, 0.15, 2000 + dtype)
        yield lambda dtype=dtype: case_to_csr(dtype, 37, 29, 0.25, 2010 + dtype)
        yield lambda dtype=dtype: case_to_bcsr(dtype, 9, 10, 1.0, 2020 + dtype, "_dense", shift=True)
        yield lambda dtype=dtype: case_to_csr(dtype, 10, 9, 1.0, 2030 + dtype, "_dense", shift=True)
        yield lambda dtype=dtype: case_convert_empty_rows(dtype, dtype % 2 == 1, 2040 + dtype)
        yield lambda dtype=dtype: case_convert_high_index(dtype, (1 << 31) - dtype, dtype % 2 == 0,
                                                          2050 + dtype)
    for index, (m, k) in enumerate([(1, 1), (1, 7), (7, 1), (5, 6)]):
        dtype = TYPES[index]
        yield lambda m=m, k=k, dtype=dtype, index=index: \
            case_to_bcsr(dtype, m, k, 1.0, 2060 + index)
        yield lambda m=m, k=k, dtype=TYPES[3 - index], index=index: \
            case_to_csr(dtype, m, k, 1.0, 2064 + index)
    yield lambda: case_convert_empty_rows(FP64, True, 2070)
    yield lambda: case_convert_empty_rows(INT8, False, 2071)
    yield lambda: case_convert_no_entries(FP32, False, 2072)
    yield lambda: case_convert_no_entries(BF16, True, 2073)
    yield lambda: case_convert_all_zero_blocks(FP64, 2074)
    yield lambda: case_convert_all_zero_blocks(BF16, 2075)
    yield lambda: case_convert_high_index(FP32, 1 << 31, True, 2076)
    yield lambda: case_convert_high_index(INT8, 1 << 31, False, 2077)
    seed = 2080
    for to_csr_direction in (False, True):
        for variant in ("exact", "short1", "zero"):
            for dtype in (FP32, BF16) if variant != "zero" else (INT8,):
                seed += 1
                yield lambda dtype=dtype, d=to_csr_direction, v=variant, s=seed: \
                    case_convert_cap(dtype, d, v, s)
        for fault in ("rowptr_first", "rowptr_decrease", "rowptr_last", "colidx_range",
                      "colidx_order", "colidx_repeat"):
            seed += 1
            dtype = TYPES[seed % 4]
            yield lambda dtype=dtype, d=to_csr_direction, f=fault, s=seed: \
                case_convert_fault(dtype, d, f, s)
        yield lambda d=to_csr_direction: case_convert_read_error(FP32 if d else BF16, d, 2110 + d)
        yield lambda d=to_csr_direction: case_convert_abort(FP64 if d else FP32, d, 2112 + d)


def vector_cases():
    for dtype in TYPES:
        for length in (15, 16, 17):
            yield lambda dtype=dtype, length=length: \
                case_dot(dtype, length, 2200 + 4 * length + dtype, phases=(length % 4, 3))
            yield lambda dtype=dtype, length=length: \
                case_axpy(dtype, length, 2300 + 4 * length + dtype, phases=(3, length % 4))
        yield lambda dtype=dtype: case_axpy(dtype, 1, 2400 + dtype)
        yield lambda dtype=dtype: case_dot(dtype, 1000, 2410 + dtype, "_phase", phases=(1, 2))
        yield lambda dtype=dtype: case_axpy(dtype, 1000, 2420 + dtype, "_phase", phases=(2, 3))
        yield lambda dtype=dtype: case_dot(dtype, 1000, 2430 + dtype, "_same", same=True)
        yield lambda dtype=dtype: case_vector_read_error(DOT if dtype % 2 else AXPY, dtype,
                                                         2440 + dtype)
        yield lambda dtype=dtype: case_vector_abort(AXPY if dtype % 2 else DOT, dtype, 2450 + dtype)
        if dtype == INT8:
            yield lazy(big_axpy_name(dtype), lambda dtype=dtype: case_big_axpy(dtype, 2460 + dtype))
        if dtype != INT8:
            for kind in ("nan", "snan", "infs", "zero_inf", "subnormal", "huge"):
                yield lambda dtype=dtype, kind=kind: \
                    case_dot(dtype, 40, 2500 + 10 * dtype + len(kind), "_" + kind, kind=kind)
                yield lambda dtype=dtype, kind=kind: \
                    case_axpy(dtype, 40, 2600 + 10 * dtype + len(kind), "_" + kind, kind=kind)
    yield lambda: case_axpy(INT8, 1000, 2700, "_wrap", alpha=0x7FFFFFF0)
    yield lambda: case_vector_huge_length(DOT, FP32, 1 << 31, 2702)
    yield lambda: case_vector_huge_length(AXPY, FP64, (1 << 31) - 1, 2703)
    yield lambda: case_vector_huge_length(AXPY, INT8, 1 << 31, 2704)


def spmm_cases():
    shapes = [(9, 13, 1, 3, 1), (10, 7, 4, 4, 9), (11, 14, 128, 131, 128), (6, 5, 130, 130, 133)]
    for dtype in TYPES:
        for index, (m, k, ncols, ldb, ldc) in enumerate(shapes):
            yield lambda dtype=dtype, m=m, k=k, n=ncols, ldb=ldb, ldc=ldc, index=index: \
                case_spmm(dtype, m, k, n, ldb, ldc, 2800 + 10 * dtype + index,
                          phases=(index % 4, (index + 1) % 4))
        yield lambda dtype=dtype: case_spmm(dtype, 13, 9, 70, 70, 75, 2840 + dtype, alpha=-0.75,
                                            beta=0.0, label="_beta0")
        yield lambda dtype=dtype: case_spmm(dtype, 7, 10, 33, 35, 33, 2850 + dtype, alpha=-1.25,
                                            beta=2.0, label="_alpha_neg")
        yield lambda dtype=dtype: case_spmm_empty_rows(dtype, 2860 + dtype)
        yield lambda dtype=dtype: case_spmm_read_error(dtype, 2870 + dtype)
        yield lambda dtype=dtype: case_spmm_abort(dtype, 2880 + dtype)
    yield lambda: case_spmm(FP32, 5, 6, 8200, 8203, 8210, 2890, density=0.5, label="_panels")
    yield lambda: case_spmm(FP64, 6, 5, 4100, 4100, 4100, 2891, density=0.5, label="_panels")
    yield lambda: case_spmm(BF16, 3, 7, 8193, 8200, 8193, 2892, beta=0.0, density=0.5,
                            label="_panels")
    yield lambda: case_spmm(INT8, 5, 5, 8197, 8197, 8199, 2893, density=0.5, label="_panels")
    yield lambda: case_spmm(FP32, 3, 5, 16390, 16390, 16391, 2894, density=0.6, label="_panels")
    yield lambda: case_spmm(FP64, 2, 3, 9000, 9001, 9002, 2895, density=0.8, label="_panels")
    yield lambda: case_spmm_example(2896)


# first cases of each command

def case_convert_basic_to_bcsr(dtype, m, k, seed, cap_short=False):
    suffix = "_overflow" if cap_short else ""
    case = command_case("convert_csr_bcsr4_%s_%dx%d%s" % (TYPE_NAMES[dtype], m, k, suffix), seed)
    rng = case.rng
    rows, cols, raw = random_pattern(rng, m, k, 0.15, dtype)
    raw[::5] = 0
    csr = to_csr(rows, cols, raw, m, k, dtype)
    e = in_bytes(dtype)
    blocks = to_bcsr(rows, cols, raw, m, k, dtype).nnzb
    cap = blocks // 2 if cap_short else blocks + 3
    desc = Descriptor(opcode=CONVERT, dtype=dtype, m=m, k=k, a_nnz=csr.nnz, cap=cap)
    desc.a_rowptr = case.place(csr.rowptr.astype("<u8").tobytes())
    desc.a_colidx = case.place(csr.colidx.astype("<u4").tobytes())
    desc.a_values = case.place(csr.values.tobytes())
    desc.c_rowptr = case.output(8 * (ceil4(m) + 1))
    desc.c_colidx = case.output(4 * cap, align=4)
    desc.c_values = case.output(16 * e * cap)
    return single(case, desc)


def case_convert_basic_to_csr(dtype, m, k, seed, cap_short=False):
    suffix = "_overflow" if cap_short else ""
    case = command_case("convert_bcsr4_csr_%s_%dx%d%s" % (TYPE_NAMES[dtype], m, k, suffix), seed)
    rng = case.rng
    matrix = random_matrix(case, dtype, m, k, 0.2)
    values = matrix.values.reshape(-1, 16)
    negative_zero = {FP64: 1 << 63, FP32: 1 << 31, BF16: 1 << 15, INT8: 0}[dtype]
    nan = {FP64: 0x7FF8000000000001, FP32: 0x7FC00001, BF16: 0x7FC1, INT8: -1}[dtype]
    if len(values):
        values[0, 0] = negative_zero
        values[-1, 5] = nan
    e = in_bytes(dtype)
    full = sum(1 for p in range(matrix.nnzb) for _ in range(16)) + 16
    cap = 7 if cap_short else full
    desc = Descriptor(opcode=CONVERT, dtype=dtype, flags=FLAG_TO_CSR, m=m, k=k, cap=cap)
    desc.a_rowptr, desc.a_colidx, desc.a_values = place_bcsr(case, matrix)
    desc.a_nnz = matrix.nnzb
    desc.c_rowptr = case.output(8 * (m + 1))
    desc.c_colidx = case.output(4 * cap, align=4)
    desc.c_values = case.output(e * cap, align=max(e, 1))
    return single(case, desc)



def basic_vector_values(rng, dtype, length, special):
    raw = random_values(rng, dtype, length)
    if special and dtype != INT8 and length > 4:
        picks = {FP64: [0x7FF0000000000000, 0x0000000000000001, 0x8000000000000000],
                 FP32: [0x7F800000, 0x00000001, 0x80000000],
                 BF16: [0x7F80, 0x0001, 0x8000]}[dtype]
        raw[1:4] = picks
    return raw


def case_dot_basic(dtype, length, seed, same_array=False, special=False):
    label = "_same" if same_array else ("_special" if special else "")
    case = command_case("dot_%s_%d%s" % (TYPE_NAMES[dtype], length, label), seed)
    x = place_vector(case, dtype, basic_vector_values(case.rng, dtype, length, special))
    y = x if same_array else place_vector(case, dtype, basic_vector_values(case.rng, dtype, length, special))
    desc = Descriptor(opcode=DOT, dtype=dtype, m=length).set(x=x, dot_y=y)
    desc.result = case.output(8, align=8)
    return single(case, desc)


def case_axpy_basic(dtype, length, seed, special=False):
    case = command_case("axpy_%s_%d%s" % (TYPE_NAMES[dtype], length, "_special" if special else ""), seed)
    x = place_vector(case, dtype, basic_vector_values(case.rng, dtype, length, special))
    y = case.output(length * out_bytes(dtype), y_initial(case, dtype, length, "random"))
    alpha = encode_scalar(dtype, -7 if dtype == INT8 else -0.375)
    desc = Descriptor(opcode=AXPY, dtype=dtype, m=length).set(x=x, y=y, alpha=alpha)
    return single(case, desc)


def case_spmm_basic(dtype, m, k, ncols, ldc, seed, beta_zero=False):
    case = command_case("spmm_%s_%dx%d_n%d_ldc%d%s" % (TYPE_NAMES[dtype], m, k, ncols, ldc,
                                                    "_beta0" if beta_zero else ""), seed)
    matrix = random_matrix(case, dtype, m, k, 0.3)
    ldb = ncols + 3
    dense_b = place_vector(case, dtype, random_values(case.rng, dtype, k * ldb))
    o = out_bytes(dtype)
    size = ((m - 1) * ldc + ncols) * o
    c_init = y_initial(case, dtype, (m - 1) * ldc + ncols, "nan" if beta_zero else "random")
    dense_c = case.output(size, c_init)
    alpha, beta = scalars(dtype, *((3, 0 if beta_zero else -2) if dtype == INT8
                                   else (0.5, 0.0 if beta_zero else 1.5)))
    desc = Descriptor(opcode=SPMM, dtype=dtype, m=m, k=k, n=ncols, ldb=ldb, ldc=ldc)
    desc.a_rowptr, desc.a_colidx, desc.a_values = place_bcsr(case, matrix)
    desc.a_nnz = matrix.nnzb
    desc.set(dense_b=dense_b, dense_c=dense_c, alpha=alpha, beta=beta)
    return single(case, desc)


COMMAND_GROUPS = {"convert": {CONVERT}, "vector": {DOT, AXPY}, "spmm": {SPMM}}


def first_cases(group):
    for dtype in TYPES:
        if group == "convert":
            yield lambda dtype=dtype: case_convert_basic_to_bcsr(dtype, 23, 19, 1200 + dtype)
            yield lambda dtype=dtype: case_convert_basic_to_csr(dtype, 23, 19, 1210 + dtype)
        elif group == "vector":
            yield lambda dtype=dtype: case_dot_basic(dtype, 1000, 1300 + dtype)
            yield lambda dtype=dtype: case_dot_basic(dtype, 5, 1310 + dtype, same_array=True)
            yield lambda dtype=dtype: case_dot_basic(dtype, 1, 1320 + dtype)
            yield lambda dtype=dtype: case_axpy_basic(dtype, 1000, 1400 + dtype)
            yield lambda dtype=dtype: case_axpy_basic(dtype, 5, 1410 + dtype)
        else:
            yield lambda dtype=dtype: case_spmm_basic(dtype, 9, 13, 130, 130, 1500 + dtype)
            yield lambda dtype=dtype: case_spmm_basic(dtype, 9, 13, 130, 137, 1510 + dtype)
    if group == "convert":
        yield lambda: case_convert_basic_to_bcsr(FP32, 30, 30, 1220, cap_short=True)
        yield lambda: case_convert_basic_to_csr(BF16, 30, 30, 1221, cap_short=True)
    elif group == "vector":
        yield lambda: case_dot_basic(FP32, 64, 1330, special=True)
        yield lambda: case_axpy_basic(FP64, 64, 1430, special=True)
    else:
        yield lambda: case_spmm_basic(FP32, 6, 7, 130, 131, 1520, beta_zero=True)


def group_cases(group):
    yield from first_cases(group)
    yield from {"convert": convert_cases, "vector": vector_cases, "spmm": spmm_cases}[group]()


def command_cases():
    for group in COMMAND_GROUPS:
        yield from group_cases(group)
    yield from check_cases()


# output regions that end inside a beat, and the extent checks of the descriptor

def partial_spmv(case, dtype, m, phase, k=11):
    matrix = random_matrix(case, dtype, m, k, 0.4)
    a_rowptr, a_colidx, a_values = place_bcsr(case, matrix)
    x = place_vector(case, dtype, random_values(case.rng, dtype, matrix.k))
    y = output_at(case, m * out_bytes(dtype), y_initial(case, dtype, m, "random"), phase=phase)
    return Descriptor(opcode=SPMV, dtype=dtype, m=m, k=matrix.k, a_rowptr=a_rowptr,
                      a_colidx=a_colidx, a_values=a_values, a_nnz=matrix.nnzb).set(
        x=x, y=y, alpha=scalars(dtype, 3 if dtype == INT8 else 1.5, 0)[0], beta=0)


def partial_gemm(case, opcode, phase):
    import gen_spgemm
    a = random_matrix(case, FP32, 9, 13, 0.4)
    b = random_matrix(case, FP32, 13, 10, 0.4)
    d = gen_spgemm.spgemm_inputs(case, a, b, opcode)
    d.c_rowptr = output_at(case, 8 * (ceil4(d.m) + 1), phase=phase)
    if opcode == SPGEMM:
        d.cap = gen_spgemm.structural_count(a, b)
        d.c_colidx = output_at(case, 4 * d.cap, phase=phase)
        d.c_values = output_at(case, 64 * d.cap, phase=phase)
    return d


def case_write_region_partial_beats():
    # each output starts at the first or last beat of a 256-byte granule and ends inside a beat,
    # where a burst padded to the granule would carry beats without strobes
    case = command_case("write_region_partial_beats", 2950)
    descs = [partial_spmv(case, FP32, 5, 0), partial_spmv(case, FP64, 9, 0),
             partial_spmv(case, BF16, 21, 3), partial_spmv(case, INT8, 37, 2),
             partial_gemm(case, SPGEMM, 0), partial_gemm(case, SYMBOLIC, 3)]
    x = place_at(case, raw_bytes(FP32, random_values(case.rng, FP32, 37)))
    y = output_at(case, 37 * 4, raw_bytes(FP32, old_y(case, FP32, 37), "out"), phase=1)
    descs.append(Descriptor(opcode=AXPY, dtype=FP32, m=37).set(x=x, y=y, alpha=default_alpha(FP32)))
    dot = Descriptor(opcode=DOT, dtype=FP64, m=3).set(
        x=place_at(case, raw_bytes(FP64, random_values(case.rng, FP64, 3))),
        dot_y=place_at(case, raw_bytes(FP64, random_values(case.rng, FP64, 3))))
    dot.result = output_at(case, 8, phase=0)
    descs.append(dot)
    matrix = random_matrix(case, FP32, 7, 6, 0.5)
    to_csr_desc_ = Descriptor(opcode=CONVERT, dtype=FP32, flags=FLAG_TO_CSR, m=7, k=6,
                              a_nnz=matrix.nnzb, cap=13)
    to_csr_desc_.a_rowptr, to_csr_desc_.a_colidx, to_csr_desc_.a_values = place_bcsr(case, matrix)
    to_csr_desc_.c_rowptr = output_at(case, 8 * 8, phase=3)
    to_csr_desc_.c_colidx = output_at(case, 4 * 13, phase=0)
    to_csr_desc_.c_values = output_at(case, 4 * 13, phase=0)
    descs.append(to_csr_desc_)
    q = 6
    case.cpl(q, 16)
    case.enable(q)
    for index, desc in enumerate(descs):
        desc.tag = 0x2950 + index
        case.post(q, desc)
        case.settle()
        case.wait_records(q)
    case.wait_idle()
    case.total(q)
    expect_ok(case, (OK, OVERFLOW), q)
    return case


EXTENT_FIELDS = {
    SPMV: ["a_rowptr", "a_colidx", "a_values", "x", "y"],
    SPMM: ["a_rowptr", "a_colidx", "a_values", "dense_b", "dense_c"],
    SPGEMM: ["a_rowptr", "a_colidx", "a_values", "b_rowptr", "b_colidx", "b_values", "c_rowptr",
             "c_colidx", "c_values"],
    SYMBOLIC: ["a_rowptr", "a_colidx", "b_rowptr", "b_colidx", "p"],
    CONVERT: ["a_rowptr", "a_colidx", "a_values", "c_rowptr", "c_colidx", "c_values"],
    DOT: ["x", "dot_y", "result"],
    AXPY: ["x", "y"],
}

EXTENT_NAMES = {SPMV: "spmv", SPMM: "spmm", SPGEMM: "spgemm", SYMBOLIC: "symbolic", DOT: "dot",
                AXPY: "axpy"}


def extent_base(size, align):
    """The lowest aligned base whose array still reaches past 2^64 - 1, or None when an aligned
    array of this size always fits (the DOT result)."""
    base = -(-((1 << 64) - size + 1) // align) * align
    return base if base < 1 << 64 else None


def extent_descriptor(case, opcode, to_csr):
    import gen_spgemm
    dtype = FP32
    if opcode in (SPMV, SPMM):
        matrix = random_matrix(case, dtype, 24, 20, 0.4)
        alpha, beta = scalars(dtype, 1.5, -0.5)
        if opcode == SPMM:
            return spmm_desc(case, matrix, 10, 12, 11, alpha, beta)
        d = partial_spmv(case, dtype, 24, 0, k=20)
        return d.set(beta=beta)
    if opcode in (SPGEMM, SYMBOLIC):
        return partial_gemm(case, opcode, 1)
    if opcode == CONVERT:
        if to_csr:
            matrix = random_matrix(case, dtype, 23, 19, 0.3)
            return to_csr_desc(case, matrix, 40)
        csr, _ = csr_matrix(case.rng, dtype, 23, 19, 0.2)
        return to_bcsr_desc(case, csr, bcsr_blocks(csr) + 3)
    raw = random_values(case.rng, dtype, 40)
    return vector_desc(case, opcode, dtype, raw, raw if opcode == DOT else old_y(case, dtype, 40),
                       alpha=default_alpha(dtype))


def field_alignment(opcode, to_csr, field_name):
    if field_name in ("a_rowptr", "b_rowptr", "c_rowptr", "p", "result"):
        return 8
    if field_name in ("a_colidx", "b_colidx", "c_colidx"):
        return 4
    csr_values = (field_name == "a_values" and not to_csr) or (field_name == "c_values" and to_csr)
    if opcode == CONVERT and csr_values:
        return 4
    return 64


DIMENSIONS = {SPMV: "mk", SPMM: "mkn", SPGEMM: "mkn", SYMBOLIC: "mkn", CONVERT: "mk", DOT: "m",
              AXPY: "m"}
COUNTS = {SPMV: ["a_nnz"], SPMM: ["a_nnz"], SPGEMM: ["a_nnz", "b_nnz", "cap"],
          SYMBOLIC: ["a_nnz", "b_nnz"], CONVERT: ["a_nnz", "cap"], DOT: [], AXPY: []}


def descriptor_variants(good, opcode, to_csr):
    """(label, fields, fault) for every bound of the descriptor check, one fault each."""
    variants = []
    if opcode != SYMBOLIC:
        variants.append(("type 4", {"dtype": 4}, "type"))
    for name in DIMENSIONS[opcode]:
        variants.append(("%s 0" % name, {name: 0}, "dim_" + name))
        fields = {name: (1 << 31) + 1}
        if opcode == SPMM and name == "n":
            fields.update(ldb=(1 << 31) + 1, ldc=(1 << 31) + 1)
        variants.append(("%s 2^31 + 1" % name, fields, "dim_" + name))
    if opcode == SPMM:
        variants.append(("ldb n - 1", {"ldb": good.n - 1}, "leading_dimension"))
        variants.append(("ldc n - 1", {"ldc": good.n - 1}, "leading_dimension"))
    for name in COUNTS[opcode]:
        variants.append(("%s 2^32 + 1" % name, {name: (1 << 32) + 1}, "count_" + name))
    for name in EXTENT_FIELDS[opcode]:
        shift = field_alignment(opcode, to_csr, name) // 2
        variants.append(("%s misaligned" % name, {name: getattr(good, name) + shift}, "alignment"))

    # each array or region alone moved to the lowest aligned base that ends past 2^64 - 1
    sizes = dict(zip(EXTENT_FIELDS[opcode], operand_arrays(good) + output_regions(good)))
    if opcode in (SPMV, SPMM, AXPY):
        # y and dense C are read and written, so they are named once
        sizes = dict(zip(EXTENT_FIELDS[opcode], operand_arrays(good)))
    for name in EXTENT_FIELDS[opcode]:
        size = sizes[name][1]
        base = extent_base(size, max(8, field_alignment(opcode, to_csr, name)))
        if base is None:
            continue
        variants.append(("%s ends past 2^64 - 1" % name, {name: base}, None))
    return variants


def case_descriptor_check(opcode, to_csr=False):
    # every bound of the descriptor check, each met alone, with no data access before the record
    name = EXTENT_NAMES.get(opcode, "convert_bcsr4_csr" if to_csr else "convert_csr_bcsr4")
    case = command_case("descriptor_check_%s" % name, 2960 + opcode + 8 * to_csr)
    good = extent_descriptor(case, opcode, to_csr)
    assert not descriptor_faults(good)
    q = 11
    case.cpl(q, 16)
    case.enable(q)
    for index, (label, fields, fault) in enumerate(descriptor_variants(good, opcode, to_csr)):
        desc = Descriptor(**good.__dict__)
        desc.set(**fields)
        desc.tag = 0x2960 + index
        faults = descriptor_faults(desc)
        if fault is None:
            assert faults in (["operand"], ["region"], ["operand", "region"]), (label, faults)
        else:
            assert faults == [fault], (label, faults)
        case.comment(label)
        case.line("no_access_begin")
        case.post(q, desc)
        case.settle()
        case.wait_records(q)
        case.line("no_access_end")
        case.resume(q)
    case.comment("the same descriptor with every field in range runs")
    good.tag = 0x29FF
    case.post(q, good)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    statuses = [w[1] >> 16 & 0xF for w, _ in case.records[q]]
    assert statuses[:-1] == [BAD_DESCRIPTOR] * (len(statuses) - 1), statuses
    assert statuses[-1] in (OK, OVERFLOW), statuses
    return case


def check_cases():
    yield case_write_region_partial_beats
    for opcode in (SPMV, SPMM, SPGEMM, SYMBOLIC, DOT, AXPY):
        yield lambda opcode=opcode: case_descriptor_check(opcode)
    yield lambda: case_descriptor_check(CONVERT)
    yield lambda: case_descriptor_check(CONVERT, to_csr=True)


# the same cases again under other memory timing
COMMAND_VARIANTS = [
    ("convert_csr_bcsr4_fp32_37x29_slowwrite", "convert_csr_bcsr4_fp32_37x29",
     "+wr_latency=400 +wr_jitter=300 +wr_stall=50"),
    ("convert_bcsr4_csr_bf16_37x29_stall50", "convert_bcsr4_csr_bf16_37x29",
     "+rd_stall=50 +wr_stall=50"),
    ("convert_bcsr4_csr_int8_37x29_slowwrite", "convert_bcsr4_csr_int8_37x29",
     "+wr_latency=400 +wr_jitter=300 +wr_stall=50"),
    ("convert_csr_bcsr4_fp64_37x29_fastmem", "convert_csr_bcsr4_fp64_37x29",
     "+rd_latency=0 +rd_jitter=0 +wr_latency=0 +wr_jitter=0"),
    ("dot_fp64_1000_phase_stall50", "dot_fp64_1000_phase", "+rd_stall=50 +wr_stall=50"),
    ("axpy_fp32_1000_phase_slowwrite", "axpy_fp32_1000_phase",
     "+wr_latency=400 +wr_jitter=300 +wr_stall=50"),
    ("axpy_bf16_1000_phase_nointerleave", "axpy_bf16_1000_phase", "+rd_interleave=0 +rd_jitter=400"),
    ("spmm_fp32_11x14_n128_ldb131_ldc128_slowwrite", "spmm_fp32_11x14_n128_ldb131_ldc128",
     "+wr_latency=400 +wr_jitter=300 +wr_stall=50"),
    ("spmm_fp64_6x5_n130_ldb130_ldc133_stall50", "spmm_fp64_6x5_n130_ldb130_ldc133",
     "+rd_stall=50 +wr_stall=50"),
    ("spmm_int8_10x7_n4_ldb4_ldc9_fastmem", "spmm_int8_10x7_n4_ldb4_ldc9",
     "+rd_latency=0 +rd_jitter=0 +wr_latency=0 +wr_jitter=0"),
    ("spmm_fp32_5x6_n8200_ldb8203_ldc8210_panels_slowwrite",
     "spmm_fp32_5x6_n8200_ldb8203_ldc8210_panels", "+wr_latency=400 +wr_jitter=300 +wr_stall=50"),
]
