#!/usr/bin/env python3
import os
import sys

import numpy as np
import scipy.sparse

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from irz_matrix import random_pattern, random_values, to_bcsr, to_bits, to_csr, to_numbers
from irz_memory import Memory
from irz_model import (ALL_OPCODES, AXPY, BAD_COLIDX, BAD_DESCRIPTOR, BAD_ROWPTR, CONVERT, DOT,
                       FLAG_TO_CSR, OK, READ_ERROR, SPGEMM, SPMM, SPMV, SYMBOLIC, Descriptor,
                       Engine, ceil4)
from irz_numeric import BF16, FP32, FP64, INT8, TYPE_NAMES, encode_scalar, in_numpy

UNIT = {FP64: 2.0 ** -53, FP32: 2.0 ** -24, BF16: 2.0 ** -24}
failures = []


def report(name, ok, detail=""):
    print("%-48s %s%s" % (name, "ok" if ok else "FAIL", "  " + detail if detail else ""))
    if not ok:
        failures.append(name)


def gamma(n, u):
    return n * u / (1 - n * u)


class Arena:
    def __init__(self):
        self.mem = Memory()
        self.cursor = 0x10000

    def put(self, data, align=64):
        data = bytes(data)
        self.cursor = (self.cursor + 64 + align - 1) // align * align
        addr = self.cursor
        self.mem.write(addr, data)
        self.cursor += max(len(data), 1)
        return addr

    def array(self, values, dtype):
        return self.put(np.asarray(values).astype(np.dtype(dtype).newbyteorder("<")).tobytes())

    def bcsr(self, matrix):
        return (self.array(matrix.rowptr, np.uint64), self.array(matrix.colidx, np.uint32),
                self.array(matrix.values, in_numpy(matrix.dtype)), matrix.nnzb)

    def zeros(self, size):
        return self.put(bytes(size))


def out_type(dtype):
    return np.uint64 if dtype == FP64 else np.uint32


def out_numbers(dtype, raw):
    if dtype == FP64:
        return raw.view(np.float64)
    if dtype == INT8:
        return raw.view(np.int32).astype(np.int64)
    return raw.view(np.float32).astype(np.float64)


def run_spmv(matrix, x_raw, alpha=None, beta=0, y_old=None):
    arena = Arena()
    rowptr, colidx, values, nnzb = arena.bcsr(matrix)
    x = arena.array(x_raw, in_numpy(matrix.dtype))
    o = 8 if matrix.dtype == FP64 else 4
    y = arena.array(y_old, out_type(matrix.dtype)) if y_old is not None else arena.zeros(o * matrix.m)
    alpha = encode_scalar(matrix.dtype, 1) if alpha is None else alpha
    d = Descriptor(opcode=SPMV, dtype=matrix.dtype, m=matrix.m, k=matrix.k, a_rowptr=rowptr,
                   a_colidx=colidx, a_values=values, a_nnz=nnzb).set(x=x, y=y, alpha=alpha, beta=beta)
    outcome = Engine().run(d, arena.mem)
    return outcome, arena.mem.read_array(y, matrix.m, out_type(matrix.dtype))


# hand-computed chains

def hand_block(dtype, rows):
    entries = [(r, c, rows[r][c]) for r in range(4) for c in range(4)]
    raw = np.array([v for _, _, v in entries], dtype=in_numpy(dtype))
    return to_bcsr([e[0] for e in entries], [e[1] for e in entries], raw, 4, 4, dtype)


def check_hand():
    one = 0x3F800000
    near = 0x3F800800  # 1 + 2^-12
    matrix = hand_block(FP32, [[0xBF800000, near, 0, 0],
                               [0, 0, 0, 0x3A83126F],
                               [0x4B800000, one, one, 0],
                               [0, 0, 0, 0xC0E00000]])
    x = np.array([one, near, 0x40400000, 0x3F000000], dtype=np.uint32)
    # row 0: -1, then fma(1+2^-12, 1+2^-12, -1) = 2^-11 + 2^-24 exactly (a split mul/add gives 2^-11)
    # row 1: 0.001f * 0.5 is exact
    # row 2: 2^24 + 1.000244 rounds up to 2^24 + 2, then + 3 ties to even at 2^24 + 4
    outcome, y = run_spmv(matrix, x, alpha=encode_scalar(FP32, 2.0), beta=0x80000000,
                          y_old=np.full(4, 0x7FC00001, dtype=np.uint32))
    want = [0x3A800400, 0x3A83126F, 0x4C000002, 0xC0E00000]
    report("hand fp32 4x4 chain, beta -0 over NaN y", list(y) == want and not outcome.invalid,
           " ".join("%08x" % v for v in y))

    # beta 0.5 over y_old 1 2 3 4: row 0 is 0.5 + 2^-10 + 2^-23 exactly, row 1 rounds
    # 1.00100000005 to 1 + 8389 ulp, row 2 drops the 1.5, row 3 is -7 + 2
    outcome, y = run_spmv(matrix, x, alpha=encode_scalar(FP32, 2.0), beta=encode_scalar(FP32, 0.5),
                          y_old=to_bits(FP32, [1.0, 2.0, 3.0, 4.0]))
    want = [0x3F004002, 0x3F8020C5, 0x4C000002, 0xC0A00000]
    report("hand fp32 4x4 chain, alpha 2 beta 0.5", list(y) == want,
           " ".join("%08x" % v for v in y))

    inf, ninf, big, snan = 0x7F800000, 0xFF800000, 0x7F7FFFFF, 0x7F800001
    matrix = hand_block(FP32, [[one, 0, inf, 0], [0, snan, 0, 0], [big, big, 0, 0], [inf, ninf, 0, 0]])
    x = np.array([0x40000000, one, 0, 0x3F000000], dtype=np.uint32)
    outcome, y = run_spmv(matrix, x)
    want = [0x7FC00000, 0x7FC00000, 0x7F800000, 0x7FC00000]
    report("hand fp32 inf*0, sNaN, overflow, inf-inf",
           list(y) == want and outcome.invalid and outcome.overflow,
           " ".join("%08x" % v for v in y) + " inv=%d ovf=%d" % (outcome.invalid, outcome.overflow))

    matrix = hand_block(FP32, [[big, big, 0, 0]] * 4)
    outcome, y = run_spmv(matrix, x)
    report("hand fp32 overflow alone", outcome.overflow and not outcome.invalid)

    matrix = hand_block(FP32, [[one, one, 0, 0], [0x80000000, 0x80000000, 0, 0],
                               [0x80000000, 0, 0, 0], [0, 0, 0, one]])
    x = np.array([one, 0xBF800000, 0x40000000, 0x80000000], dtype=np.uint32)
    outcome, y = run_spmv(matrix, x)
    report("hand fp32 cancellation gives +0", list(y) == [0, 0, 0, 0], " ".join("%08x" % v for v in y))
    outcome, y = run_spmv(matrix, x, alpha=encode_scalar(FP32, -1.0))
    report("hand fp32 alpha -1 on +0 gives -0", list(y) == [0x80000000] * 4)
    outcome, y = run_spmv(matrix, x, alpha=encode_scalar(FP32, -1.0), beta=encode_scalar(FP32, 1.0),
                          y_old=np.full(4, 0x80000000, dtype=np.uint32))
    report("hand fp32 -0 plus beta -0 keeps -0", list(y) == [0x80000000] * 4)

    matrix = hand_block(INT8, [[-128, -128, -128, -128]] * 4)
    x = np.full(4, -128, dtype=np.int8)
    outcome, y = run_spmv(matrix, x, alpha=0x10000, beta=0xFFFFFFFF,
                          y_old=np.array([5, 0, 0x80000000, 0x7FFFFFFF], dtype=np.uint32))
    want = [0xFFFFFFFB, 0, 0x80000000, 0x80000001]
    report("hand int8 wrap", list(y) == want and not outcome.invalid,
           " ".join("%08x" % v for v in y))

    matrix = hand_block(BF16, [[0x3F81, 0xBF80, 0, 0]] * 4)
    x = np.array([0x3F81, 0x3F80, 0x7F81, 0], dtype=np.uint16)
    outcome, y = run_spmv(matrix, x)
    report("hand bf16 widening and sNaN", list(y) == [0x7FC00000] * 4 and outcome.invalid)
    matrix = hand_block(BF16, [[0xBF80, 0x3F81, 0, 0]] * 4)
    x = np.array([0x3F80, 0x3F81, 0, 0], dtype=np.uint16)
    # -1, then (1+2^-7)^2 - 1 = 2^-6 + 2^-14, exact in binary32 and not in bfloat16
    outcome, y = run_spmv(matrix, x)
    report("hand bf16 chain in binary32", list(y) == [0x3C808000] * 4, "%08x" % y[0])


# scipy and numpy references

def dense_input(dtype, raw):
    return to_numbers(dtype, raw)


def within(name, got, exact, magnitude, n, dtype, extra=""):
    u = UNIT[dtype]
    bound = (gamma(n, u) + gamma(n, 2.0 ** -53)) * magnitude + 1e-300
    error = np.abs(got - exact)
    worst = float(np.max(error / bound)) if error.size else 0.0
    report(name, bool(np.all(error <= bound)), "n=%d worst=%.3f of bound %s" % (n, worst, extra))


def check_spmv(rng, dtype, m, k, density):
    rows, cols, raw = random_pattern(rng, m, k, density, dtype)
    matrix = to_bcsr(rows, cols, raw, m, k, dtype, rng=rng)
    x_raw = random_values(rng, dtype, k)
    outcome, y = run_spmv(matrix, x_raw)
    a = scipy.sparse.csr_matrix((dense_input(dtype, raw), (rows, cols)), shape=(m, k))
    x = dense_input(dtype, x_raw)
    name = "spmv %s %dx%d" % (TYPE_NAMES[dtype], m, k)
    if dtype == INT8:
        exact = (a.astype(np.int64) @ x.astype(np.int64)).astype(np.int64)
        wrapped = ((exact + 2 ** 31) % 2 ** 32) - 2 ** 31
        report(name + " exact", np.array_equal(out_numbers(dtype, y), wrapped))
        return
    n = 4 * max(np.diff(matrix.rowptr.astype(np.int64)).max(initial=0), 1)
    within(name, out_numbers(dtype, y), a @ x, abs(a) @ np.abs(x), n, dtype)


def check_spmm(rng, dtype, m, k, n, density):
    rows, cols, raw = random_pattern(rng, m, k, density, dtype)
    matrix = to_bcsr(rows, cols, raw, m, k, dtype, rng=rng)
    ldb, ldc = n + 3, n + 5
    b_raw = random_values(rng, dtype, k * ldb)
    arena = Arena()
    rowptr, colidx, values, nnzb = arena.bcsr(matrix)
    b_addr = arena.array(b_raw, in_numpy(dtype))
    o = 8 if dtype == FP64 else 4
    c_addr = arena.zeros(o * m * ldc)
    d = Descriptor(opcode=SPMM, dtype=dtype, m=m, k=k, n=n, ldb=ldb, ldc=ldc, a_rowptr=rowptr,
                   a_colidx=colidx, a_values=values, a_nnz=nnzb).set(
        dense_b=b_addr, dense_c=c_addr, alpha=encode_scalar(dtype, 1), beta=0)
    outcome = Engine(ALL_OPCODES).run(d, arena.mem)
    got = arena.mem.read_array(c_addr, m * ldc, out_type(dtype)).reshape(m, ldc)[:, :n]
    a = scipy.sparse.csr_matrix((dense_input(dtype, raw), (rows, cols)), shape=(m, k))
    b = dense_input(dtype, b_raw).reshape(k, ldb)[:, :n]
    name = "spmm %s %dx%dx%d" % (TYPE_NAMES[dtype], m, k, n)
    if dtype == INT8:
        exact = a.astype(np.int64) @ b.astype(np.int64)
        wrapped = ((exact + 2 ** 31) % 2 ** 32) - 2 ** 31
        report(name + " exact", outcome.status == OK and np.array_equal(out_numbers(dtype, got), wrapped))
        return
    chain = 4 * max(np.diff(matrix.rowptr.astype(np.int64)).max(initial=0), 1)
    within(name, out_numbers(dtype, got), a @ b, abs(a) @ np.abs(b), chain, dtype)


def read_bcsr_dense(mem, rowptr_addr, colidx_addr, values_addr, m, n, dtype):
    mb = ceil4(m)
    rowptr = mem.read_array(rowptr_addr, mb + 1, np.uint64)
    nnzb = int(rowptr[-1])
    colidx = mem.read_array(colidx_addr, nnzb, np.uint32)
    values = out_numbers(dtype, mem.read_array(values_addr, 16 * nnzb, out_type(dtype))).reshape(-1, 16)
    dense = np.zeros((4 * mb, 4 * ceil4(n)))
    for row in range(mb):
        for p in range(int(rowptr[row]), int(rowptr[row + 1])):
            col = int(colidx[p])
            dense[4 * row:4 * row + 4, 4 * col:4 * col + 4] = values[p].reshape(4, 4)
    return dense, nnzb, colidx, rowptr


def check_spgemm(rng, dtype, m, k, n, density):
    a_rows, a_cols, a_raw = random_pattern(rng, m, k, density, dtype)
    b_rows, b_cols, b_raw = random_pattern(rng, k, n, density, dtype)
    a_mat = to_bcsr(a_rows, a_cols, a_raw, m, k, dtype, rng=rng)
    b_mat = to_bcsr(b_rows, b_cols, b_raw, k, n, dtype, rng=rng)
    arena = Arena()
    a_ptr, a_idx, a_val, a_nnz = arena.bcsr(a_mat)
    b_ptr, b_idx, b_val, b_nnz = arena.bcsr(b_mat)
    cap = ceil4(m) * ceil4(n)
    o = 8 if dtype == FP64 else 4
    c_ptr = arena.zeros(8 * (ceil4(m) + 1))
    c_idx = arena.zeros(4 * cap)
    c_val = arena.zeros(16 * o * cap)
    d = Descriptor(opcode=SPGEMM, dtype=dtype, m=m, k=k, n=n, a_rowptr=a_ptr, a_colidx=a_idx,
                   a_values=a_val, a_nnz=a_nnz, b_rowptr=b_ptr, b_colidx=b_idx, b_values=b_val,
                   b_nnz=b_nnz, c_rowptr=c_ptr, c_colidx=c_idx, c_values=c_val, cap=cap)
    outcome = Engine(ALL_OPCODES).run(d, arena.mem)
    got, count, colidx, rowptr = read_bcsr_dense(arena.mem, c_ptr, c_idx, c_val, m, n, dtype)
    ordered = all(np.all(np.diff(colidx[int(rowptr[r]):int(rowptr[r + 1])].astype(np.int64)) > 0)
                  for r in range(ceil4(m)))
    a = scipy.sparse.csr_matrix((dense_input(dtype, a_raw), (a_rows, a_cols)), shape=(m, k))
    b = scipy.sparse.csr_matrix((dense_input(dtype, b_raw), (b_rows, b_cols)), shape=(k, n))
    name = "spgemm %s %dx%dx%d" % (TYPE_NAMES[dtype], m, k, n)
    report(name + " structure", outcome.status == OK and outcome.count == count and ordered,
           "count=%d" % count)
    got = got[:m, :n]
    if dtype == INT8:
        exact = (a.astype(np.int64) @ b.astype(np.int64)).toarray()
        wrapped = ((exact + 2 ** 31) % 2 ** 32) - 2 ** 31
        report(name + " exact", np.array_equal(got, wrapped))
        return
    within(name, got, (a @ b).toarray(), (abs(a) @ abs(b)).toarray(), k, dtype)

    # symbolic bounds the kept count, and equals the structural count from scipy
    p_addr = arena.zeros(8 * (ceil4(m) + 1))
    d_sym = Descriptor(opcode=SYMBOLIC, dtype=0xF, m=m, k=k, n=n, a_rowptr=a_ptr, a_colidx=a_idx,
                       a_nnz=a_nnz, b_rowptr=b_ptr, b_colidx=b_idx, b_nnz=b_nnz, c_rowptr=p_addr)
    sym = Engine(ALL_OPCODES).run(d_sym, arena.mem)
    pattern_a = scipy.sparse.csr_matrix((np.ones(a_mat.nnzb), a_mat.colidx.astype(np.int64),
                                         a_mat.rowptr.astype(np.int64)), shape=(ceil4(m), ceil4(k)))
    pattern_b = scipy.sparse.csr_matrix((np.ones(b_mat.nnzb), b_mat.colidx.astype(np.int64),
                                         b_mat.rowptr.astype(np.int64)), shape=(ceil4(k), ceil4(n)))
    structural = (pattern_a @ pattern_b).nnz
    report("symbolic %s %dx%dx%d" % (TYPE_NAMES[dtype], m, k, n),
           sym.status == OK and sym.count == structural and sym.count >= count,
           "count=%d" % sym.count)


def check_vectors(rng, dtype, length):
    x_raw = random_values(rng, dtype, length)
    y_raw = random_values(rng, dtype, length)
    arena = Arena()
    x = arena.array(x_raw, in_numpy(dtype))
    y = arena.array(y_raw, in_numpy(dtype))
    result = arena.zeros(8)
    d = Descriptor(opcode=DOT, dtype=dtype, m=length).set(x=x, dot_y=y, result=result)
    outcome = Engine(ALL_OPCODES).run(d, arena.mem)
    raw = arena.mem.read_array(result, 1, np.uint64)
    same = int(raw[0]) == outcome.result
    value = out_numbers(dtype, raw if dtype == FP64 else raw.view(np.uint32)[:1])
    xs, ys = dense_input(dtype, x_raw), dense_input(dtype, y_raw)
    name = "dot %s n=%d" % (TYPE_NAMES[dtype], length)
    if dtype == INT8:
        exact = int(np.dot(xs.astype(np.int64), ys.astype(np.int64)))
        report(name + " exact", same and int(value[0]) == ((exact + 2 ** 31) % 2 ** 32) - 2 ** 31)
    else:
        within(name, value, np.array([np.dot(xs, ys)]), np.array([np.dot(np.abs(xs), np.abs(ys))]),
               length, dtype, "record=%s" % same)

    alpha = -3 if dtype == INT8 else 0.625
    yo_raw = random_values(rng, FP64 if dtype == FP64 else FP32, length) if dtype != INT8 \
        else rng.integers(-2 ** 31, 2 ** 31, length).astype(np.int32).view(np.uint32)
    y_out = arena.array(yo_raw, out_type(dtype))
    d = Descriptor(opcode=AXPY, dtype=dtype, m=length).set(x=x, y=y_out,
                                                           alpha=encode_scalar(dtype, alpha))
    Engine(ALL_OPCODES).run(d, arena.mem)
    got = out_numbers(dtype, arena.mem.read_array(y_out, length, out_type(dtype)))
    old = out_numbers(dtype, np.asarray(yo_raw).astype(out_type(dtype)))
    name = "axpy %s n=%d" % (TYPE_NAMES[dtype], length)
    if dtype == INT8:
        exact = alpha * xs.astype(np.int64) + old
        report(name + " exact", np.array_equal(got, ((exact + 2 ** 31) % 2 ** 32) - 2 ** 31))
    else:
        within(name, got, alpha * xs + old, np.abs(alpha * xs) + np.abs(old), 1, dtype)


def check_convert(rng, dtype, m, k):
    rows, cols, raw = random_pattern(rng, m, k, 0.2, dtype)
    raw[::7] = 0
    csr = to_csr(rows, cols, raw, m, k, dtype)
    arena = Arena()
    e = {FP64: 8, FP32: 4, BF16: 2, INT8: 1}[dtype]
    s_ptr = arena.array(csr.rowptr, np.uint64)
    s_idx = arena.array(csr.colidx, np.uint32)
    s_val = arena.array(csr.values, in_numpy(dtype))
    cap = ceil4(m) * ceil4(k)
    d_ptr, d_idx, d_val = arena.zeros(8 * (ceil4(m) + 1)), arena.zeros(4 * cap), arena.zeros(16 * e * cap)
    d = Descriptor(opcode=CONVERT, dtype=dtype, m=m, k=k, a_rowptr=s_ptr, a_colidx=s_idx,
                   a_values=s_val, a_nnz=csr.nnz, c_rowptr=d_ptr, c_colidx=d_idx, c_values=d_val,
                   cap=cap)
    first = Engine(ALL_OPCODES).run(d, arena.mem)
    expect = to_bcsr(rows, cols, raw, m, k, dtype)
    got_ptr = arena.mem.read_array(d_ptr, ceil4(m) + 1, np.uint64)
    got_idx = arena.mem.read_array(d_idx, expect.nnzb, np.uint32)
    got_val = arena.mem.read_array(d_val, 16 * expect.nnzb, in_numpy(dtype))
    report("convert csr to bcsr4 %s %dx%d" % (TYPE_NAMES[dtype], m, k),
           first.count == expect.nnzb and np.array_equal(got_ptr, expect.rowptr)
           and np.array_equal(got_idx, expect.colidx) and np.array_equal(got_val, expect.values))

    back_ptr, back_idx, back_val = arena.zeros(8 * (m + 1)), arena.zeros(4 * csr.nnz), arena.zeros(e * csr.nnz)
    d2 = Descriptor(opcode=CONVERT, dtype=dtype, flags=FLAG_TO_CSR, m=m, k=k, a_rowptr=d_ptr,
                    a_colidx=d_idx, a_values=d_val, a_nnz=expect.nnzb, c_rowptr=back_ptr,
                    c_colidx=back_idx, c_values=back_val, cap=csr.nnz)
    second = Engine(ALL_OPCODES).run(d2, arena.mem)
    nonzero = to_numbers(dtype, csr.values) != 0
    kept = scipy.sparse.csr_matrix((csr.values[nonzero].astype(np.float64) if dtype == INT8
                                    else to_numbers(dtype, csr.values)[nonzero],
                                    (np.repeat(np.arange(m), np.diff(csr.rowptr.astype(np.int64)))[nonzero],
                                     csr.colidx[nonzero])), shape=(m, k))
    kept.sort_indices()
    got_ptr = arena.mem.read_array(back_ptr, m + 1, np.uint64).astype(np.int64)
    got_idx = arena.mem.read_array(back_idx, kept.nnz, np.uint32)
    report("convert bcsr4 to csr %s drops zeros" % TYPE_NAMES[dtype],
           second.status == OK and second.count == kept.nnz
           and np.array_equal(got_ptr, kept.indptr) and np.array_equal(got_idx, kept.indices))


def check_errors():
    rng = np.random.default_rng(7)
    rows, cols, raw = random_pattern(rng, 16, 16, 0.4, FP32)
    matrix = to_bcsr(rows, cols, raw, 16, 16, FP32)
    matrix.colidx[1] = matrix.colidx[0]
    arena = Arena()
    rowptr, colidx, values, nnzb = arena.bcsr(matrix)
    d = Descriptor(opcode=SPMV, dtype=FP32, m=16, k=16, a_rowptr=rowptr, a_colidx=colidx,
                   a_values=values, a_nnz=nnzb).set(x=arena.zeros(64), y=arena.zeros(64),
                                                    alpha=encode_scalar(FP32, 1))
    outcome = Engine().run(d, arena.mem)
    first_row_has_two = matrix.rowptr[1] >= 2
    report("bad colidx reports the repeated index",
           outcome.status == BAD_COLIDX and outcome.err_addr == colidx + 4 or not first_row_has_two)
    d.a_nnz = nnzb + 1
    outcome = Engine().run(d, arena.mem)
    report("bad rowptr reports the last entry", outcome.status == BAD_ROWPTR
           and (BAD_ROWPTR, rowptr + 8 * 4) in outcome.errors)


def check_reads():
    # A row 0 holds blocks at k = 0, 1 and 2, and only B row 1 holds blocks
    a = to_bcsr([0, 1, 2], [0, 4, 8], np.ones(3, dtype=np.float32).view(np.uint32), 4, 12, FP32)
    b = to_bcsr([4, 5], [0, 3], np.ones(2, dtype=np.float32).view(np.uint32), 12, 4, FP32)
    arena = Arena()
    a_fields = arena.bcsr(a)
    b_fields = arena.bcsr(b)
    d = Descriptor(opcode=SPGEMM, dtype=FP32, m=4, k=12, n=4, a_rowptr=a_fields[0],
                   a_colidx=a_fields[1], a_values=a_fields[2], a_nnz=a.nnzb, b_rowptr=b_fields[0],
                   b_colidx=b_fields[1], b_values=b_fields[2], b_nnz=b.nnzb, c_rowptr=arena.zeros(16),
                   c_colidx=arena.zeros(4), c_values=arena.zeros(64), cap=1)
    must = Engine().run(d, arena.mem.copy(), bad_reads={d.a_values + 64})
    report("spgemm A block with a B row must be read", must.status == READ_ERROR
           and must.err_addr == d.a_values + 64 and must.other is None)
    may = Engine().run(d, arena.mem.copy(), bad_reads={d.a_values + 128})
    report("spgemm A block without a B row may be read", may.status == OK and may.count == 1
           and may.other is not None and may.other.status == READ_ERROR
           and may.other.err_addr == d.a_values + 128)
    far = Engine().run(d, arena.mem.copy(), bad_reads={d.a_values + 4096})
    report("beat outside the operand granules is never read", far.status == OK and far.other is None)
    symbolic = Descriptor(**d.__dict__)
    symbolic.opcode = SYMBOLIC
    counts = set()
    for type_field in (0, 1, 15):
        symbolic.dtype = type_field
        counts.add(Engine().run(symbolic, arena.mem.copy()).count)
    report("symbolic ignores its type field", counts == {1})
    past = Descriptor(**d.__dict__)
    past.a_values = (1 << 64) - 128
    report("operand past 2^64 - 1 is a bad descriptor",
           Engine().run(past, arena.mem.copy()).status == BAD_DESCRIPTOR)


def check_directed_cases():
    import gen_cases
    want = {"hand": [0x3F004002, 0x3F8020C5, 0x4C000002, 0xC0A00000],
            "nan_inf": [0x7FC00000, 0x7FC00000, 0x7F800000, 0x7FC00000],
            "cancel": [0x80000000] * 4}
    flags = {"hand": 0, "nan_inf": 3, "cancel": 0}
    for kind, values in want.items():
        case = gen_cases.case_spmv_directed(kind)
        y = list(case.model.read_array(case.desc.y, 4, np.uint32))
        word1 = case.records[0][0][0][1]
        report("directed case %s" % case.name, y == values and (word1 >> 24 & 3) == flags[kind]
               and (word1 >> 16 & 0xF) == OK, " ".join("%08x" % v for v in y))


def check_case_files(folder):
    import gen_cases
    import irz_replay
    makers = list(gen_cases.spmv_cases()) + list(gen_cases.queue_cases())
    bad = []
    for maker in makers:
        case = maker()
        path = case.write(folder)
        problems = irz_replay.compare(path)
        if problems:
            bad.append("%s: %s" % (case.name, problems[0]))
    report("case files replay (%d cases)" % len(makers), not bad, "; ".join(bad[:3]))


def check_command_files(folder):
    # a replay of the written files through the model gives the records and memory expected;
    # cases that kill a running command do not replay
    import gen_commands
    import irz_replay
    bad, count = [], 0
    for group in gen_commands.COMMAND_GROUPS:
        for maker in gen_commands.group_cases(group):
            case = maker()
            if not hasattr(case, "records") or "abort" in case.name:
                continue
            count += 1
            problems = irz_replay.compare(case.write(folder), ALL_OPCODES)
            if problems:
                bad.append("%s: %s" % (case.name, problems[0]))
    report("command case files replay (%d cases)" % count, not bad, "; ".join(bad[:3]))


def main():
    rng = np.random.default_rng(2024)
    check_hand()
    check_directed_cases()
    for dtype in (FP64, FP32, BF16, INT8):
        check_spmv(rng, dtype, 61, 75, 0.15)
        check_spmv(rng, dtype, 9, 1500, 0.6)
        check_spmm(rng, dtype, 13, 22, 7, 0.3)
        check_spgemm(rng, dtype, 21, 26, 19, 0.15)
        check_vectors(rng, dtype, 257)
        check_convert(rng, dtype, 14, 19)
    check_errors()
    check_reads()
    check_case_files(sys.argv[1] if len(sys.argv) > 1 else "build/model/cases")
    check_command_files(sys.argv[1] if len(sys.argv) > 1 else "build/model/cases")
    if failures:
        print("FAIL %d checks: %s" % (len(failures), ", ".join(failures)))
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
