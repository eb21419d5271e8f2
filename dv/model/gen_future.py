import numpy as np

from gen_cases import (TYPES, place_bcsr, place_vector, random_matrix, scalars, single,
                       y_initial)
from irz_case import Case
from irz_matrix import banded_pattern, random_pattern, random_values, to_bcsr, to_bits, to_csr
from irz_model import (ALL_OPCODES, AXPY, BAD_COLIDX, BAD_ROWPTR, CONVERT, DOT, FLAG_TO_CSR, OK,
                       OVERFLOW, SPGEMM, SPMM, SYMBOLIC, Descriptor, ceil4)
from irz_numeric import BF16, FP32, FP64, INT8, TYPE_NAMES, encode_scalar, in_bytes, out_bytes


def future_case(name, seed):
    return Case(name, seed, build=ALL_OPCODES)


def status_of(case, q=0, index=0):
    return case.records[q][index][0][1] >> 16 & 0xF


# spgemm and symbolic

def spgemm_desc(case, a, b, cap=None, opcode=SPGEMM, tag=0):
    dtype = a.dtype
    a_ptr, a_idx, a_val = place_bcsr(case, a)
    b_ptr, b_idx, b_val = place_bcsr(case, b)
    mb = ceil4(a.m)
    d = Descriptor(opcode=opcode, dtype=dtype, tag=tag, m=a.m, k=a.k, n=b.k, a_rowptr=a_ptr,
                   a_colidx=a_idx, a_values=a_val, a_nnz=a.nnzb, b_rowptr=b_ptr, b_colidx=b_idx,
                   b_values=b_val, b_nnz=b.nnzb)
    d.c_rowptr = case.output(8 * (mb + 1))
    if opcode == SPGEMM:
        cap = structural_count(a, b) if cap is None else cap
        d.cap = cap
        d.c_colidx = case.output(4 * cap, align=4)
        d.c_values = case.output(16 * out_bytes(dtype) * cap)
    else:
        d.b_values = 0
        d.a_values = 0
    return d


def structural_count(a, b):
    total = 0
    for row in range(len(a.rowptr) - 1):
        columns = set()
        for p in range(int(a.rowptr[row]), int(a.rowptr[row + 1])):
            kblock = int(a.colidx[p])
            columns.update(int(c) for c in b.colidx[int(b.rowptr[kblock]):int(b.rowptr[kblock + 1])])
        total += len(columns)
    return total


def blocks_matrix(rng, dtype, m, k, blocks, fill=1.0):
    blocks = sorted(set(blocks))
    rows, cols = [], []
    for block_row, block_col in blocks:
        for position in range(16):
            r, c = divmod(position, 4)
            i, j = 4 * block_row + r, 4 * block_col + c
            if i < m and j < k and (fill >= 1.0 or rng.random() < fill or position == 0):
                rows.append(i)
                cols.append(j)
    raw = random_values(rng, dtype, len(rows))
    return to_bcsr(rows, cols, raw, m, k, dtype, rng=rng)


def case_spgemm_random(dtype, m, k, n, density, seed):
    case = future_case("spgemm_%s_%dx%dx%d" % (TYPE_NAMES[dtype], m, k, n), seed)
    a = random_matrix(case, dtype, m, k, density)
    b = random_matrix(case, dtype, k, n, density)
    return single(case, spgemm_desc(case, a, b))


def case_spgemm_banded(dtype, size, diagonals, seed):
    case = future_case("spgemm_banded_%s_%d_d%d" % (TYPE_NAMES[dtype], size, diagonals), seed)
    rows, cols, raw = banded_pattern(case.rng, size, diagonals, dtype)
    a = to_bcsr(rows, cols, raw, size, size, dtype, rng=case.rng)
    return single(case, spgemm_desc(case, a, a))


def case_spgemm_window(first, last, dtype, window_rows, seed):
    case = future_case("spgemm_window_c%d_%d_%s" % (first, last, TYPE_NAMES[dtype]), seed)
    rng = case.rng
    n = 4 * (last + 1) - 1
    m, k = 4 * window_rows, 16
    a = blocks_matrix(rng, dtype, m, k, [(i, i % 4) for i in range(window_rows)])
    b_blocks = []
    for kblock in range(4):
        inner = rng.choice(np.arange(first + 1, last), min(12, last - first - 1), replace=False)
        b_blocks += [(kblock, int(c)) for c in [first, last] + list(inner)]
    b = blocks_matrix(rng, dtype, k, n, b_blocks, fill=0.5)
    return single(case, spgemm_desc(case, a, b))


def case_spgemm_long_row(dtype, blocks, seed):
    case = future_case("spgemm_long_row_%s_%d" % (TYPE_NAMES[dtype], blocks), seed)
    rng = case.rng
    a = blocks_matrix(rng, dtype, 6, 4 * blocks, [(0, j) for j in range(blocks)] + [(1, 3)], fill=0.4)
    b = blocks_matrix(rng, dtype, 4 * blocks, 40, [(j, (j * 7) % 10) for j in range(blocks)], fill=0.4)
    return single(case, spgemm_desc(case, a, b))


def case_spgemm_extent(dtype, seed):
    half = 1024 if dtype == FP64 else 2048
    case = future_case("spgemm_extent_%s_h%d" % (TYPE_NAMES[dtype], half), seed)
    rng = case.rng
    extents = [half - 1, half, 3 * half + 5]
    n = 4 * max(extents) + 8
    a = blocks_matrix(rng, dtype, 12, 12, [(0, 0), (1, 1), (2, 2)], fill=0.5)
    b_blocks = []
    for row, extent in enumerate(extents):
        base = 8 * (row + 1) + 3
        first = base
        last = base - base % 8 + extent - 1
        inner = rng.choice(np.arange(first + 1, last), 40, replace=False)
        b_blocks += [(row, c) for c in [first, last] + [int(c) for c in inner]]
    b = blocks_matrix(rng, dtype, 12, n, b_blocks, fill=0.3)
    case.notes.append("extent counts columns from the first column rounded down to 8")
    return single(case, spgemm_desc(case, a, b))


def case_spgemm_cancel(dtype, seed):
    case = future_case("spgemm_cancel_%s" % TYPE_NAMES[dtype], seed)
    rng = case.rng
    m, k, n = 16, 16, 16
    a_values = np.round(rng.standard_normal((4, 16)) * 3)
    a_raw = []
    rows, cols = [], []
    for block_row in range(4):
        for kblock in (0, 1):
            for position in range(16):
                r, c = divmod(position, 4)
                rows.append(4 * block_row + r)
                cols.append(4 * kblock + c)
                sign = -1 if kblock == 1 and block_row % 2 == 0 else 1
                a_raw.append(sign * a_values[block_row, position])
    a = to_bcsr(rows, cols, to_bits(dtype, np.array(a_raw)), m, k, dtype)
    b_vals = np.round(rng.standard_normal(16) * 3)
    rows, cols, raw = [], [], []
    for kblock in (0, 1):
        for jblock in (0, 2):
            for position in range(16):
                r, c = divmod(position, 4)
                rows.append(4 * kblock + r)
                cols.append(4 * jblock + c)
                raw.append(b_vals[position] if jblock == 0 or kblock == 0 else -b_vals[position])
    b = to_bcsr(rows, cols, to_bits(dtype, np.array(raw)), k, n, dtype)
    case.notes.append("even block rows cancel in column 0 and odd ones in column 2")
    return single(case, spgemm_desc(case, a, b))


def case_spgemm_overflow(dtype, seed):
    case = future_case("spgemm_overflow_%s" % TYPE_NAMES[dtype], seed)
    a = random_matrix(case, dtype, 30, 30, 0.2)
    b = random_matrix(case, dtype, 30, 30, 0.2)
    count = structural_count(a, b)
    desc = spgemm_desc(case, a, b, cap=max(count // 2, 1))
    single(case, desc)
    assert status_of(case) == OVERFLOW
    return case


def malformed_b(case, dtype, referenced, fault):
    rng = case.rng
    a = blocks_matrix(rng, dtype, 16, 24, [(0, 0), (0, 2), (1, 2), (2, 4), (3, 0)], fill=0.5)
    b = blocks_matrix(rng, dtype, 24, 24, [(k, j) for k in range(6) for j in (1, 3, 4)], fill=0.5)
    row = 2 if referenced else 3
    if fault == "colidx":
        b.colidx[int(b.rowptr[row]) + 1] = b.colidx[int(b.rowptr[row])]
    else:
        # entry 3 breaks row 2, which A uses; entry 4 breaks rows 3 and 4, which A then never uses
        entry = 3 if referenced else 4
        if not referenced:
            a = blocks_matrix(rng, dtype, 16, 24, [(0, 0), (0, 2), (1, 2), (3, 0)], fill=0.5)
        b.rowptr[entry] = b.rowptr[entry - 1] - 1
    return a, b


def case_spgemm_malformed_b(referenced, fault, opcode=SPGEMM):
    name = "%s_b_%s_%s" % ("spgemm" if opcode == SPGEMM else "symbolic", fault,
                           "referenced" if referenced else "unreferenced")
    case = future_case(name, 700 + 2 * referenced + (fault == "rowptr") + 4 * (opcode == SYMBOLIC))
    a, b = malformed_b(case, FP32, referenced, fault)
    nnz = b.nnzb
    desc = spgemm_desc(case, a, b, opcode=opcode, cap=64)
    desc.b_nnz = nnz
    single(case, desc)
    expected = (BAD_COLIDX if fault == "colidx" else BAD_ROWPTR) if referenced else OK
    assert status_of(case) == expected, (name, status_of(case))
    return case


def case_symbolic(m, k, n, density, seed):
    case = future_case("symbolic_%dx%dx%d" % (m, k, n), seed)
    a = random_matrix(case, FP32, m, k, density)
    b = random_matrix(case, FP32, k, n, density)
    desc = spgemm_desc(case, a, b, opcode=SYMBOLIC)
    desc.dtype = 0xF
    return single(case, desc)


# convert

def case_convert_to_bcsr(dtype, m, k, seed, cap_short=False):
    suffix = "_overflow" if cap_short else ""
    case = future_case("convert_csr_bcsr4_%s_%dx%d%s" % (TYPE_NAMES[dtype], m, k, suffix), seed)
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


def case_convert_to_csr(dtype, m, k, seed, cap_short=False):
    suffix = "_overflow" if cap_short else ""
    case = future_case("convert_bcsr4_csr_%s_%dx%d%s" % (TYPE_NAMES[dtype], m, k, suffix), seed)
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


# dense vector and matrix commands

def vector_values(rng, dtype, length, special):
    raw = random_values(rng, dtype, length)
    if special and dtype != INT8 and length > 4:
        picks = {FP64: [0x7FF0000000000000, 0x0000000000000001, 0x8000000000000000],
                 FP32: [0x7F800000, 0x00000001, 0x80000000],
                 BF16: [0x7F80, 0x0001, 0x8000]}[dtype]
        raw[1:4] = picks
    return raw


def case_dot(dtype, length, seed, same_array=False, special=False):
    label = "_same" if same_array else ("_special" if special else "")
    case = future_case("dot_%s_%d%s" % (TYPE_NAMES[dtype], length, label), seed)
    x = place_vector(case, dtype, vector_values(case.rng, dtype, length, special))
    y = x if same_array else place_vector(case, dtype, vector_values(case.rng, dtype, length, special))
    desc = Descriptor(opcode=DOT, dtype=dtype, m=length).set(x=x, dot_y=y)
    desc.result = case.output(8, align=8)
    return single(case, desc)


def case_axpy(dtype, length, seed, special=False):
    case = future_case("axpy_%s_%d%s" % (TYPE_NAMES[dtype], length, "_special" if special else ""), seed)
    x = place_vector(case, dtype, vector_values(case.rng, dtype, length, special))
    y = case.output(length * out_bytes(dtype), y_initial(case, dtype, length, "random"))
    alpha = encode_scalar(dtype, -7 if dtype == INT8 else -0.375)
    desc = Descriptor(opcode=AXPY, dtype=dtype, m=length).set(x=x, y=y, alpha=alpha)
    return single(case, desc)


def case_spmm(dtype, m, k, ncols, ldc, seed, beta_zero=False):
    case = future_case("spmm_%s_%dx%d_n%d_ldc%d%s" % (TYPE_NAMES[dtype], m, k, ncols, ldc,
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


def future_cases():
    seed = 1000
    for dtype in TYPES:
        yield lambda dtype=dtype: case_spgemm_random(dtype, 37, 29, 41, 0.1, 1000 + dtype)
        yield lambda dtype=dtype: case_spgemm_cancel(dtype, 1010 + dtype)
        yield lambda dtype=dtype: case_spgemm_overflow(dtype, 1020 + dtype)
        yield lambda dtype=dtype: case_spgemm_extent(dtype, 1030 + dtype)
    yield lambda: case_spgemm_banded(FP32, 256, 32, 1040)
    yield lambda: case_spgemm_banded(FP64, 130, 9, 1041)
    yield lambda: case_spgemm_window(5, 132, FP32, 16, 1050)
    yield lambda: case_spgemm_window(7, 2054, FP32, 1, 1051)
    yield lambda: case_spgemm_window(3, 2050, FP32, 1, 1052)
    yield lambda: case_spgemm_window(5, 68, FP64, 16, 1053)
    yield lambda: case_spgemm_long_row(FP32, 2000, 1060)
    yield lambda: case_spgemm_long_row(FP64, 1000, 1061)
    for referenced in (True, False):
        for fault in ("colidx", "rowptr"):
            yield lambda referenced=referenced, fault=fault: case_spgemm_malformed_b(referenced, fault)
        yield lambda referenced=referenced: case_spgemm_malformed_b(referenced, "colidx", SYMBOLIC)
    yield lambda: case_symbolic(41, 37, 29, 0.1, 1100)
    yield lambda: case_symbolic(5, 9, 1, 0.5, 1101)
    for dtype in TYPES:
        yield lambda dtype=dtype: case_convert_to_bcsr(dtype, 23, 19, 1200 + dtype)
        yield lambda dtype=dtype: case_convert_to_csr(dtype, 23, 19, 1210 + dtype)
        yield lambda dtype=dtype: case_dot(dtype, 1000, 1300 + dtype)
        yield lambda dtype=dtype: case_dot(dtype, 5, 1310 + dtype, same_array=True)
        yield lambda dtype=dtype: case_dot(dtype, 1, 1320 + dtype)
        yield lambda dtype=dtype: case_axpy(dtype, 1000, 1400 + dtype)
        yield lambda dtype=dtype: case_axpy(dtype, 5, 1410 + dtype)
        yield lambda dtype=dtype: case_spmm(dtype, 9, 13, 130, 130, 1500 + dtype)
        yield lambda dtype=dtype: case_spmm(dtype, 9, 13, 130, 137, 1510 + dtype)
    yield lambda: case_convert_to_bcsr(FP32, 30, 30, 1220, cap_short=True)
    yield lambda: case_convert_to_csr(BF16, 30, 30, 1221, cap_short=True)
    yield lambda: case_dot(FP32, 64, 1330, special=True)
    yield lambda: case_axpy(FP64, 64, 1430, special=True)
    yield lambda: case_spmm(FP32, 6, 7, 130, 131, 1520, beta_zero=True)
