import numpy as np

from gen_cases import TYPES, place_bcsr, random_matrix, small_spmv
from irz_case import Case
from irz_matrix import banded_pattern, padding_value, random_values, to_bcsr, to_bits
from irz_memory import BEAT, beats_of
from irz_model import (ABORTED, ALL_OPCODES, BAD_COLIDX, BAD_ROWPTR, OK, OVERFLOW, READ_ERROR,
                       SPGEMM, SYMBOLIC, WRITE_ERROR, Descriptor, Engine, ceil4, output_regions)
from irz_numeric import BF16, FP32, FP64, INT8, TYPE_NAMES, in_numpy, out_bytes


def gemm_case(name, seed):
    return Case(name, seed, build=ALL_OPCODES)


def status_of(case, q=0, index=0):
    return case.records[q][index][0][1] >> 16 & 0xF


def count_of(case, q=0, index=0):
    return case.records[q][index][0][2]


def block_products(mem, d):
    rows = ceil4(d.m)
    a_ptr = mem.read_array(d.a_rowptr, rows + 1, np.uint64)
    a_idx = mem.read_array(d.a_colidx, int(a_ptr[-1]), np.uint32)
    total = 0
    for kblock in a_idx:
        pair = mem.read_array(d.b_rowptr + 8 * int(kblock), 2, np.uint64)
        total += int(pair[1]) - int(pair[0])
    return total


def single_gemm(case, desc, q=0, ring=16):
    # once the record is in, PERF_BUSY holds one cycle per block product, four for FP64
    case.cpl(q, ring)
    case.enable(q)
    case.post(q, desc)
    case.settle()
    case.wait_records(q)
    if desc.opcode == SPGEMM and status_of(case, q) in (OK, OVERFLOW):
        busy = block_products(case.init, desc) * (4 if desc.dtype == FP64 else 1)
        case.line("perf_busy %s 0 %d" % (case.name, busy))
    case.wait_idle()
    case.total(q)
    return case


# spgemm and symbolic

def spgemm_inputs(case, a, b, opcode=SPGEMM, tag=0):
    a_ptr, a_idx, a_val = place_bcsr(case, a)
    b_ptr, b_idx, b_val = (a_ptr, a_idx, a_val) if b is a else place_bcsr(case, b)
    d = Descriptor(opcode=opcode, dtype=a.dtype, tag=tag, m=a.m, k=a.k, n=b.k, a_rowptr=a_ptr,
                   a_colidx=a_idx, a_values=a_val, a_nnz=a.nnzb, b_rowptr=b_ptr, b_colidx=b_idx,
                   b_values=b_val, b_nnz=b.nnzb)
    if opcode == SYMBOLIC:
        d.dtype = 0xF
        d.a_values = d.b_values = 0
    return d


def spgemm_outputs(case, d, cap):
    d.c_rowptr = case.output(8 * (ceil4(d.m) + 1))
    if d.opcode == SPGEMM:
        d.cap = cap
        d.c_colidx = case.output(4 * cap, align=4)
        d.c_values = case.output(16 * out_bytes(d.dtype) * cap)
    return d


def spgemm_desc(case, a, b, cap=None, opcode=SPGEMM, tag=0):
    d = spgemm_inputs(case, a, b, opcode, tag)
    return spgemm_outputs(case, d, structural_count(a, b) if cap is None else cap)


def kept_count(case, d):
    # a dry run on a copy, with outputs far from every array of the case
    probe = Descriptor(**d.__dict__)
    probe.set(c_rowptr=0x7E00_0000_0000, c_colidx=0x7E40_0000_0000, c_values=0x7E80_0000_0000,
              cap=1 << 32)
    return Engine(ALL_OPCODES).run(probe, case.model.copy()).count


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


def case_spgemm_random(dtype, m, k, n, density, seed, name=None):
    case = gemm_case(name or "spgemm_%s_%dx%dx%d" % (TYPE_NAMES[dtype], m, k, n), seed)
    a = random_matrix(case, dtype, m, k, density)
    b = random_matrix(case, dtype, k, n, density)
    return single_gemm(case, spgemm_desc(case, a, b))


def case_spgemm_banded(dtype, size, diagonals, seed):
    case = gemm_case("spgemm_banded_%s_%d_d%d" % (TYPE_NAMES[dtype], size, diagonals), seed)
    rows, cols, raw = banded_pattern(case.rng, size, diagonals, dtype)
    a = to_bcsr(rows, cols, raw, size, size, dtype, rng=case.rng)
    return single_gemm(case, spgemm_desc(case, a, a))


def case_spgemm_window(first, last, dtype, window_rows, seed):
    case = gemm_case("spgemm_window_c%d_%d_%s" % (first, last, TYPE_NAMES[dtype]), seed)
    rng = case.rng
    n = 4 * (last + 1) - 1
    m, k = 4 * window_rows, 16
    a = blocks_matrix(rng, dtype, m, k, [(i, i % 4) for i in range(window_rows)])
    b_blocks = []
    for kblock in range(4):
        inner = rng.choice(np.arange(first + 1, last), min(12, last - first - 1), replace=False)
        b_blocks += [(kblock, int(c)) for c in [first, last] + list(inner)]
    b = blocks_matrix(rng, dtype, k, n, b_blocks, fill=0.5)
    case.notes.append("every C row spans columns %d to %d over %d A rows" % (first, last, window_rows))
    return single_gemm(case, spgemm_desc(case, a, b))


def long_row_operands(case, dtype, blocks):
    rng = case.rng
    a = blocks_matrix(rng, dtype, 6, 4 * blocks, [(0, j) for j in range(blocks)] + [(1, 3)], fill=0.4)
    b = blocks_matrix(rng, dtype, 4 * blocks, 40, [(j, (j * 7) % 10) for j in range(blocks)], fill=0.4)
    return a, b


def case_spgemm_long_row(dtype, blocks, seed):
    case = gemm_case("spgemm_long_row_%s_%d" % (TYPE_NAMES[dtype], blocks), seed)
    a, b = long_row_operands(case, dtype, blocks)
    return single_gemm(case, spgemm_desc(case, a, b))


def case_symbolic_long_row(dtype, blocks, seed):
    # same seed and draws as the SPGEMM case, so A and B have the same structure
    case = gemm_case("symbolic_long_row_%d" % blocks, seed)
    a, b = long_row_operands(case, dtype, blocks)
    return single_gemm(case, spgemm_desc(case, a, b, opcode=SYMBOLIC))


def extent_operands(case, dtype, extents, fill, inner_count=None):
    rng = case.rng
    rows = len(extents)
    n = 4 * (max(extents) + 8 * rows + 8)
    a = blocks_matrix(rng, dtype, 4 * rows, 4 * rows, [(i, i) for i in range(rows)], fill=0.5)
    b_blocks = []
    for row, extent in enumerate(extents):
        base = 8 * (row + 1) + 3
        first = base
        last = base - base % 8 + extent - 1
        if inner_count is None:
            inner = list(range(first + 1, last))
        else:
            inner = [int(c) for c in rng.choice(np.arange(first + 1, last), inner_count, replace=False)]
        b_blocks += [(row, c) for c in [first, last] + inner]
    b = blocks_matrix(rng, dtype, 4 * rows, n, b_blocks, fill=fill)
    return a, b


def case_spgemm_extent(dtype, seed):
    half = 1024 if dtype == FP64 else 2048
    case = gemm_case("spgemm_extent_%s_h%d" % (TYPE_NAMES[dtype], half), seed)
    a, b = extent_operands(case, dtype, [half - 1, half, 3 * half + 5], 0.3, inner_count=40)
    case.notes.append("extent counts columns from the first column rounded down to 8")
    return single_gemm(case, spgemm_desc(case, a, b))


def case_spgemm_extent_dense(dtype, seed):
    half = 1024 if dtype == FP64 else 2048
    case = gemm_case("spgemm_extent_dense_%s_h%d" % (TYPE_NAMES[dtype], half), seed)
    a, b = extent_operands(case, dtype, [half + 1, 3 * half + 5], 0.2)
    case.notes.append("C rows of H + 1 and 3H + 5 blocks, every block of the extent present")
    return single_gemm(case, spgemm_desc(case, a, b))


def case_spgemm_kgroup_split(dtype, seed):
    # 32 A rows on the same two k blocks, so every k-group has 32 members
    case = gemm_case("spgemm_kgroup_split_%s" % TYPE_NAMES[dtype], seed)
    rng = case.rng
    a = blocks_matrix(rng, dtype, 127, 10, [(i, k) for i in range(32) for k in (0, 2)], fill=0.6)
    b = blocks_matrix(rng, dtype, 10, 83, [(k, j) for k in (0, 1, 2) for j in (1, 4, 9, 17, 20)],
                      fill=0.6)
    return single_gemm(case, spgemm_desc(case, a, b))


def case_spgemm_bcache_cyclic(seed):
    # nine FP64 B rows of 256 blocks (288 KB) that every window walks in the same order, more
    # than the B cache holds, so lines are replaced while they are still ahead in the lookahead
    case = gemm_case("spgemm_bcache_cyclic_fp64", seed)
    rng = case.rng
    a = blocks_matrix(rng, FP64, 30, 35, [(i, k) for i in range(8) for k in range(9)], fill=0.3)
    b = blocks_matrix(rng, FP64, 35, 1021, [(k, j) for k in range(9) for j in range(256)], fill=0.1)
    return single_gemm(case, spgemm_desc(case, a, b))


def case_spgemm_cancel(dtype, seed):
    case = gemm_case("spgemm_cancel_%s" % TYPE_NAMES[dtype], seed)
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
    return single_gemm(case, spgemm_desc(case, a, b))


def case_spgemm_zero_blocks(dtype, seed):
    # 6 x 6 operands with padding garbage. Block (0, 0) of C is -0 throughout (products of
    # 2^-80 or 2^-540 underflow), block (0, 1) keeps a -0 column beside a nonzero one, and block
    # row 1 cancels exactly inside the matrix while its padding lanes would not.
    case = gemm_case("spgemm_zero_blocks_%s" % TYPE_NAMES[dtype], seed)
    size = 6
    tiny = 2.0 ** (-540 if dtype == FP64 else -80)
    weights = np.array([1, 2, 3, 1, 2, 3], dtype=float)
    a = np.zeros((size, size))
    b = np.zeros((size, size))
    if dtype == INT8:
        a[0:4] = [[1, -1, 0, 0, 0, 0], [0, 2, -2, 0, 0, 0], [3, 0, 0, -3, 0, 0], [0, 0, 1, 0, 0, -1]]
        b[:, 0:5] = -1
    else:
        a[0:4] = tiny
        b[:, 0:5] = -tiny
    a[4] = [1, 2, -3, -1, -2, 3]
    a[5] = [2, -1, 1, -2, 1, -1]
    b[:, 5] = weights
    rows, cols = np.meshgrid(np.arange(size), np.arange(size), indexing="ij")
    a_bcsr = to_bcsr(rows.ravel(), cols.ravel(), to_bits(dtype, a.ravel()), size, size, dtype,
                     rng=case.rng)
    b_bcsr = to_bcsr(rows.ravel(), cols.ravel(), to_bits(dtype, b.ravel()), size, size, dtype,
                     rng=case.rng)
    d = spgemm_desc(case, a_bcsr, b_bcsr)
    single_gemm(case, d)
    assert count_of(case) == 1, (case.name, count_of(case))
    case.notes.append("one block of four is kept, padding holds NaN, infinity and ordinary values")
    return case


def case_spgemm_overflow(dtype, seed):
    case = gemm_case("spgemm_overflow_%s" % TYPE_NAMES[dtype], seed)
    a = random_matrix(case, dtype, 30, 30, 0.2)
    b = random_matrix(case, dtype, 30, 30, 0.2)
    count = structural_count(a, b)
    desc = spgemm_desc(case, a, b, cap=max(count // 2, 1))
    single_gemm(case, desc)
    assert status_of(case) == OVERFLOW
    return case


CAP_VARIANTS = {"exact": lambda count: count, "short1": lambda count: count - 1,
                "zero": lambda count: 0, "far": lambda count: max(1, count // 8),
                "slack": lambda count: count + 7}


def case_spgemm_cap(dtype, variant, seed):
    case = gemm_case("spgemm_cap_%s_%s" % (variant, TYPE_NAMES[dtype]), seed)
    a = random_matrix(case, dtype, 30, 27, 0.25)
    b = random_matrix(case, dtype, 27, 33, 0.25)
    d = spgemm_inputs(case, a, b)
    count = kept_count(case, d)
    cap = CAP_VARIANTS[variant](count)
    single_gemm(case, spgemm_outputs(case, d, cap))
    expected = OK if cap >= count else OVERFLOW
    assert status_of(case) == expected and count_of(case) == count, (case.name, status_of(case))
    case.notes.append("%d blocks kept, cap %d" % (count, cap))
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
    case = gemm_case(name, 700 + 2 * referenced + (fault == "rowptr") + 4 * (opcode == SYMBOLIC))
    a, b = malformed_b(case, FP32, referenced, fault)
    nnz = b.nnzb
    desc = spgemm_desc(case, a, b, opcode=opcode, cap=64)
    desc.b_nnz = nnz
    single_gemm(case, desc)
    expected = (BAD_COLIDX if fault == "colidx" else BAD_ROWPTR) if referenced else OK
    assert status_of(case) == expected, (name, status_of(case))
    return case


def case_spgemm_b_fault(fault, referenced, seed):
    # B block rows 0 to 4 hold blocks at columns 1, 3 and 4 and row 5 is empty; each fault breaks
    # exactly one checked entry when A references the row, and none otherwise
    name = "spgemm_b_%s_%s" % (fault, "referenced" if referenced else "unreferenced")
    case = gemm_case(name, seed)
    rng = case.rng
    row = {"colidx_range": 2, "rowptr_first": 0, "rowptr_last": 5, "rowptr_past_nnz": 4}[fault]
    a_blocks = [(0, 1), (0, 2), (1, 3), (2, 2), (3, 1)]
    a_blocks = a_blocks + [(2, row)] if referenced else [(r, c) for r, c in a_blocks if c != row]
    a = blocks_matrix(rng, FP32, 16, 24, a_blocks, fill=0.5)
    b = blocks_matrix(rng, FP32, 24, 22, [(k, j) for k in range(5) for j in (1, 3, 4)], fill=0.5)
    nnz = b.nnzb
    tail = None
    if fault == "colidx_range":
        b.colidx[int(b.rowptr[row]) + 2] = ceil4(b.k)
    elif fault == "rowptr_first":
        b.rowptr[0] = 1
    elif fault == "rowptr_last":
        b.rowptr[6] = nnz - 1
    else:
        # entry 5 points one past nnzb, and the index read beyond the array continues row 4 in order
        b.rowptr[5] = nnz + 1
        tail = np.array([5], dtype="<u4")
    d = spgemm_inputs(case, a, b)
    d.b_nnz = nnz
    if tail is not None:
        case.put(d.b_colidx + 4 * nnz, tail.tobytes())
    single_gemm(case, spgemm_outputs(case, d, 64))
    status = {"colidx_range": BAD_COLIDX}.get(fault, BAD_ROWPTR) if referenced else OK
    assert status_of(case) == status, (name, status_of(case))
    return case


def case_spgemm_a_colidx_order(seed):
    case = gemm_case("spgemm_a_colidx_order", seed)
    rng = case.rng
    a = blocks_matrix(rng, FP32, 16, 24, [(0, 0), (0, 2), (1, 2), (1, 4), (3, 0)], fill=0.5)
    b = blocks_matrix(rng, FP32, 24, 24, [(k, j) for k in range(6) for j in (1, 3, 4)], fill=0.5)
    a.colidx[3] = a.colidx[2]
    single_gemm(case, spgemm_desc(case, a, b, cap=64))
    assert status_of(case) == BAD_COLIDX
    return case


def case_symbolic(m, k, n, density, seed):
    case = gemm_case("symbolic_%dx%dx%d" % (m, k, n), seed)
    a = random_matrix(case, FP32, m, k, density)
    b = random_matrix(case, FP32, k, n, density)
    desc = spgemm_desc(case, a, b, opcode=SYMBOLIC)
    return single_gemm(case, desc)


# indices near 2^31

class CompactEngine(Engine):
    # B's row pointer array spans up to 2^29 entries here, more than the model can read, so the
    # model runs an equivalent command whose B keeps only the referenced rows, renumbered in order

    def __init__(self, build, real, small, operands):
        super().__init__(build)
        self.real = real
        self.small = small
        self.operands = operands

    def run(self, words_or_desc, mem, bad_reads=(), bad_writes=()):
        if words_or_desc is not self.real:
            return super().run(words_or_desc, mem, bad_reads, bad_writes)
        scratch = mem.copy()
        for addr, data in self.operands:
            scratch.write(addr, data)
        outcome = super().run(self.small, scratch, bad_reads, bad_writes)
        for base, size in output_regions(self.real):
            if size:
                mem.write(base, scratch.read(base, size))
        return outcome


HIGH_B_ROWPTR = 0x0000_6000_0000_0000
SCRATCH = 0x0000_7000_0000_0000


def case_high_index(dtype, k, n, seed, opcode=SPGEMM):
    if opcode == SPGEMM:
        name = "spgemm_high_index_%s_k%x_n%x" % (TYPE_NAMES[dtype], k, n)
    else:
        name = "symbolic_high_index_k%x_n%x" % (k, n)
    case = gemm_case(name, seed)
    rng = case.rng
    m = 9
    mb, kb, nb = ceil4(m), ceil4(k), ceil4(n)
    k_blocks = [kb - 1, kb - 2, kb - 5, kb - 300, kb - 301]
    j_blocks = [nb - 1, nb - 2, nb - 9, nb - 300, 3, 0]
    a_blocks = [(row, int(kblock)) for row in range(mb)
                for kblock in rng.choice(k_blocks, 3, replace=False)]
    a = blocks_matrix(rng, dtype, m, k, a_blocks, fill=0.6)
    used = sorted(set(int(c) for c in a.colidx))

    # B holds only the rows that A uses; rows and columns past k and n are padding
    b_rows = {kblock: sorted(int(j) for j in rng.choice(j_blocks, 3, replace=False)) for kblock in used}
    colidx, values, pointers = [], [], {}
    for kblock in used:
        pointers[kblock] = len(colidx)
        for jblock in b_rows[kblock]:
            block = random_values(rng, dtype, 16)
            for position in range(16):
                r, c = divmod(position, 4)
                if 4 * kblock + r >= k or 4 * jblock + c >= n:
                    block[position] = padding_value(rng, dtype)
            colidx.append(jblock)
            values.append(block)
    nnz = len(colidx)
    b_colidx = case.place(np.array(colidx, dtype="<u4").tobytes(), align=4)
    b_values = case.place(np.concatenate(values).astype(np.dtype(in_numpy(dtype)).newbyteorder("<"))
                          .tobytes())

    def pointer(entry):
        return sum(len(b_rows[kblock]) for kblock in used if kblock < entry)

    # only the beats around the referenced row pointer pairs exist in memory
    for kblock in used:
        for beat in beats_of(HIGH_B_ROWPTR + 8 * kblock, 16):
            first = (beat - HIGH_B_ROWPTR) // 8
            entries = [pointer(e) if e <= kb else 0 for e in range(first, first + 8)]
            case.put(beat, np.array(entries, dtype="<u8").tobytes())

    a_ptr, a_idx, a_val = place_bcsr(case, a)
    real = Descriptor(opcode=opcode, dtype=dtype, m=m, k=k, n=n, a_rowptr=a_ptr, a_colidx=a_idx,
                      a_values=a_val, a_nnz=a.nnzb, b_rowptr=HIGH_B_ROWPTR, b_colidx=b_colidx,
                      b_values=b_values, b_nnz=nnz)
    if opcode == SYMBOLIC:
        real.dtype = 0xF
        real.a_values = real.b_values = 0
    structural = sum(len(set(j for p in range(int(a.rowptr[r]), int(a.rowptr[r + 1]))
                             for j in b_rows[int(a.colidx[p])])) for r in range(mb))
    spgemm_outputs(case, real, structural)

    # the equivalent command: k blocks renumbered, the last one keeping its padding rows
    rename = {kblock: index for index, kblock in enumerate(used)}
    k_small = 4 * len(used) - (4 * kb - k if used[-1] == kb - 1 else 0)
    small = Descriptor(**real.__dict__)
    small_colidx = np.array([rename[int(c)] for c in a.colidx], dtype="<u4")
    small_rowptr = np.array([pointers[kblock] for kblock in used] + [nnz], dtype="<u8")
    small.set(k=k_small, a_colidx=SCRATCH, b_rowptr=SCRATCH + 0x10000)
    case.queues.engine = CompactEngine(ALL_OPCODES, real, small,
                                       [(SCRATCH, small_colidx.tobytes()),
                                        (SCRATCH + 0x10000, small_rowptr.tobytes())])
    single_gemm(case, real)
    assert status_of(case) == OK, (name, status_of(case))
    case.notes.append("B row pointers are present only around the %d referenced rows" % len(used))
    return case


# errors, abort and reset in mid-command

def big_spgemm(case, dtype, tag, rows=16, per_row=128):
    # 2,048 A blocks against 512 B rows of four blocks, several thousand cycles of work
    rng = case.rng
    a_blocks = [(r, int(c)) for r in range(rows) for c in rng.choice(512, per_row, replace=False)]
    a = blocks_matrix(rng, dtype, 4 * rows, 2048, a_blocks)
    b_blocks = [(kblock, int(c)) for kblock in range(512) for c in rng.choice(64, 4, replace=False)]
    b = blocks_matrix(rng, dtype, 2048, 256, b_blocks)
    return a, b


def small_gemm(case, dtype, tag, opcode=SPGEMM):
    m, k, n = (int(v) for v in case.rng.integers(5, 40, 3))
    a = random_matrix(case, dtype, m, k, 0.3)
    b = random_matrix(case, dtype, k, n, 0.3)
    return spgemm_desc(case, a, b, opcode=opcode, tag=tag)


def case_spgemm_read_error_abort():
    case = gemm_case("spgemm_read_error_abort", 800)
    faulty, other = 2, 7
    case.cpl(faulty, 16)
    case.cpl(other, 16)
    case.enable(faulty)
    a, b = big_spgemm(case, FP32, 0xE001)
    first = spgemm_desc(case, a, b, tag=0xE001)
    bad = first.a_values + BEAT * (a.nnzb // 2)
    case.bad_reads.add(bad)
    case.line("rd_err %x" % bad)
    case.post(faulty, first)
    case.post(faulty, small_gemm(case, FP32, 0xE002, SYMBOLIC))

    case.comment("queue %d stays disabled, so its descriptors stay pending" % other)
    for index, (dtype, opcode) in enumerate([(FP64, SPGEMM), (FP32, SYMBOLIC), (INT8, SPGEMM)]):
        case.post(other, small_gemm(case, dtype, 0xA000 + index, opcode))
    case.line("delay 400")
    case.abort(other)
    case.settle()
    case.wait_records(other)
    case.wait_records(faulty)
    case.line("delay 50")
    case.apb_read(0x1000 + 0x100 * faulty + 0x08, 0x00010002, 0x001F0003)
    case.apb_read(0x1000 + 0x100 * other + 0x08, 0x0, 0x001F0003)

    case.resume(faulty)
    case.settle()
    case.wait_records(faulty)
    case.enable(other)
    case.post(other, small_gemm(case, BF16, 0xA100))
    case.settle()
    case.wait_records(other)
    case.wait_idle()
    case.total(faulty)
    case.total(other)
    statuses = [w[1] >> 16 & 0xF for w, _ in case.records[faulty]]
    assert statuses == [READ_ERROR, OK], statuses
    assert [w[1] >> 16 & 0xF for w, _ in case.records[other]] == [ABORTED] * 3 + [OK]
    return case


def case_spgemm_abort_running():
    case = gemm_case("spgemm_abort_running", 801)
    q = 5
    case.cpl(q, 16)
    case.enable(q)
    a, b = big_spgemm(case, FP64, 0xB001)
    case.post(q, spgemm_desc(case, a, b, tag=0xB001))
    case.post(q, small_gemm(case, FP32, 0xB002, SYMBOLIC))
    case.line("delay 400")
    case.abort(q, running=True)
    case.wait_records(q)
    case.line("delay 50")
    case.apb_read(0x1000 + 0x100 * q + 0x08, 0x1, 0x001F0103)
    case.post(q, small_gemm(case, INT8, 0xB003))
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    case.notes.append("the running SPGEMM is killed and the pending SYMBOLIC never touches memory")
    return case


def case_spgemm_write_error():
    case = gemm_case("spgemm_write_error_bf16", 802)
    a = random_matrix(case, BF16, 40, 36, 0.3)
    b = random_matrix(case, BF16, 36, 44, 0.3)
    desc = spgemm_desc(case, a, b)
    bad = desc.c_values + BEAT * 5
    case.bad_writes.add(bad)
    case.line("wr_err %x" % bad)
    single_gemm(case, desc)
    assert status_of(case) == WRITE_ERROR
    return case


def case_spgemm_reset():
    case = gemm_case("spgemm_reset_mid_traffic", 803)
    before, after = 8, 10
    case.cpl(before, 16)
    case.enable(before)
    a, b = big_spgemm(case, FP32, 0x9000, rows=8, per_row=96)
    victims = [spgemm_desc(case, a, b, tag=0x9000), small_gemm(case, FP32, 0x9001, SYMBOLIC)]
    for desc in victims:
        case.post(before, desc)
    case.line("delay 900")
    case.line("reset 10")
    case.apb_read(0x0000, 0x495A0100)
    case.apb_read(0x1000 + 0x100 * before + 0x08, 0, 0xFFFFFFFF)
    case.apb_read(0x1000 + 0x100 * before + 0x1C, 0)
    for desc in victims:
        case.undefined += output_regions(desc)
    case.queues.queues[before].pending = []
    case.notes.append("queue %x descriptors committed before the reset expect no record" % before)

    case.cpl(after, 16)
    case.enable(after)
    for index, (dtype, opcode) in enumerate([(FP32, SPGEMM), (FP64, SYMBOLIC), (INT8, SPGEMM)]):
        case.post(after, small_gemm(case, dtype, 0x9100 + index, opcode))
    case.settle()
    case.wait_records(after)
    case.wait_idle()
    case.total(after)
    return case


def case_spgemm_stream():
    # back-to-back commands of every kind on one queue, so no state of one leaks into the next
    case = gemm_case("spgemm_mixed_stream", 804)
    q = 0
    case.cpl(q, 16)
    descs = [small_gemm(case, FP32, 0x5000), small_gemm(case, FP32, 0x5001, SYMBOLIC),
             small_spmv(case, FP64, 0x5002), small_gemm(case, INT8, 0x5003),
             small_gemm(case, FP64, 0x5004), small_gemm(case, BF16, 0x5005),
             small_gemm(case, FP64, 0x5006, SYMBOLIC), small_gemm(case, FP32, 0x5007)]
    for desc in descs:
        case.post(q, desc)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    assert all(w[1] >> 16 & 0xF == OK for w, _ in case.records[q])
    return case


# performance

PERF_SPGEMM = "spgemm_perf_fp32_banded_4096"


def case_spgemm_perf():
    case = gemm_case(PERF_SPGEMM, 4096)
    rows, cols, raw = banded_pattern(case.rng, 4096, 32, FP32)
    a = to_bcsr(rows, cols, raw, 4096, 4096, FP32)
    desc = spgemm_desc(case, a, a, tag=0x4096)
    q = 0
    case.cpl(q, 16)
    case.post(q, desc)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.line("perf_busy %s 70 %d" % (PERF_SPGEMM, block_products(case.init, desc)))
    case.wait_idle()
    case.total(q)
    products = sum(int(a.rowptr[int(c) + 1] - a.rowptr[int(c)]) for c in a.colidx)
    case.notes.append("A nnzb %d, block products %d, C blocks %d" % (a.nnzb, products,
                                                                      count_of(case)))
    return case


def spgemm_cases():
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

    # sizes and densities from one block to dense
    for dtype in TYPES:
        yield lambda dtype=dtype: case_spgemm_random(dtype, 3, 2, 1, 1.0, 1110 + dtype)
        yield lambda dtype=dtype: case_spgemm_random(dtype, 13, 11, 9, 1.0, 1120 + dtype)
    yield lambda: case_spgemm_random(FP32, 61, 53, 47, 0.3, 1130)
    yield lambda: case_spgemm_random(FP64, 201, 157, 173, 0.02, 1131)
    yield lambda: case_spgemm_random(BF16, 150, 7, 5, 0.5, 1132)
    yield lambda: case_spgemm_random(INT8, 5, 150, 130, 0.1, 1133)
    yield lambda: case_spgemm_random(FP64, 42, 35, 46, 0.6, 1134)
    yield lambda: case_symbolic(61, 53, 47, 0.3, 1135)
    yield lambda: case_symbolic(3, 2, 1, 1.0, 1136)

    # indices near 2^31
    top = 1 << 31
    yield lambda: case_high_index(FP32, top - 1, top - 1, 1140)
    yield lambda: case_high_index(FP64, top - 2, top - 3, 1141)
    yield lambda: case_high_index(BF16, top - 5, top, 1142)
    yield lambda: case_high_index(INT8, top - 1, top - 2, 1143)
    yield lambda: case_high_index(FP32, top - 1, top - 1, 1144, opcode=SYMBOLIC)

    # window extents of exactly P and P + 1 after rounding down to 8
    windows = [(5, 127, FP32, 16), (5, 128, FP32, 16), (13, 71, FP32, 32), (13, 72, FP32, 32),
               (7, 2047, FP32, 1), (7, 2048, FP32, 1), (13, 39, FP64, 32), (13, 40, FP64, 32),
               (3, 1023, FP64, 1), (3, 1024, FP64, 1), (5, 255, BF16, 8), (5, 256, BF16, 8),
               (9, 519, INT8, 4), (9, 520, INT8, 4)]
    for index, (first, last, dtype, rows) in enumerate(windows):
        yield lambda first=first, last=last, dtype=dtype, rows=rows, index=index: \
            case_spgemm_window(first, last, dtype, rows, 1150 + index)
    yield lambda: case_spgemm_kgroup_split(FP32, 1170)
    yield lambda: case_spgemm_kgroup_split(FP64, 1171)
    yield lambda: case_spgemm_bcache_cyclic(1172)

    # long rows and multi-panel rows
    yield lambda: case_symbolic_long_row(FP32, 2000, 1060)
    yield lambda: case_symbolic_long_row(FP64, 1000, 1061)
    yield lambda: case_spgemm_extent_dense(FP32, 1180)
    yield lambda: case_spgemm_extent_dense(FP64, 1181)

    # zero blocks and cap
    for dtype in TYPES:
        yield lambda dtype=dtype: case_spgemm_zero_blocks(dtype, 1190 + dtype)
    for variant in ("exact", "short1", "zero", "far", "slack"):
        yield lambda variant=variant: case_spgemm_cap(FP32, variant, 1240 + len(variant))
    yield lambda: case_spgemm_cap(FP64, "exact", 1250)
    yield lambda: case_spgemm_cap(FP64, "short1", 1251)
    yield lambda: case_spgemm_cap(BF16, "zero", 1252)
    yield lambda: case_spgemm_cap(INT8, "far", 1253)

    # malformed metadata
    seed = 1260
    for fault in ("colidx_range", "rowptr_first", "rowptr_last", "rowptr_past_nnz"):
        for referenced in (True, False):
            seed += 1
            yield lambda fault=fault, referenced=referenced, seed=seed: \
                case_spgemm_b_fault(fault, referenced, seed)
    for referenced in (True, False):
        yield lambda referenced=referenced: case_spgemm_malformed_b(referenced, "rowptr", SYMBOLIC)
    yield lambda: case_spgemm_a_colidx_order(1270)

    # errors, abort, reset and back-to-back commands
    yield case_spgemm_read_error_abort
    yield case_spgemm_abort_running
    yield case_spgemm_write_error
    yield case_spgemm_reset
    yield case_spgemm_stream
    yield from review_cases()


# symbolic type field, empty windows and reads that depend on timing

def symbolic_rows(case, rows, n):
    # A is diagonal, so C block row i is B block row i
    a = blocks_matrix(case.rng, FP32, 4 * len(rows), 4 * len(rows),
                      [(i, i) for i in range(len(rows))], fill=0.5)
    b = blocks_matrix(case.rng, FP32, 4 * len(rows), n,
                      [(i, c) for i, columns in enumerate(rows) for c in columns], fill=0.3)
    return a, b


def case_symbolic_type(type_field, rows, seed):
    label = "_".join("c" + "_".join(str(c) for c in columns) for columns in rows)
    case = gemm_case("symbolic_type%d_%s" % (type_field, label), seed)
    a, b = symbolic_rows(case, rows, 4 * (max(max(r) for r in rows) + 1))
    desc = spgemm_desc(case, a, b, opcode=SYMBOLIC)
    desc.dtype = type_field
    single_gemm(case, desc)
    pointers = [0]
    for columns in rows:
        pointers.append(pointers[-1] + len(columns))
    got = [int(v) for v in case.model.read_array(desc.p, len(rows) + 1, np.uint64)]
    assert got == pointers, (case.name, got, pointers)
    case.notes.append("type field %d, P %s" % (type_field, pointers))
    return case


def case_one_block(opcode, dtype, wide_b, seed):
    # 64 A block rows with one block at (0, 0): the first window holds one entry, the next none
    kind = "spgemm_%s" % TYPE_NAMES[dtype] if opcode == SPGEMM else "symbolic"
    name = "%s_one_block_256%s" % (kind, "_b1024" if wide_b else "")
    case = gemm_case(name, seed)
    rng = case.rng
    a = blocks_matrix(rng, dtype, 256, 256, [(0, 0)])
    if wide_b:
        columns = [0, 1023] + [int(c) for c in rng.choice(np.arange(1, 1023), 62, replace=False)]
        b_blocks = [(0, c) for c in columns] + [(5, 3), (40, 900)]
        b = blocks_matrix(rng, dtype, 256, 4 * 1024, b_blocks, fill=0.3)
        case.notes.append("B row 0 spans block columns 0 to 1023, A rows 1 to 63 are empty")
    else:
        b_blocks = [(0, 0), (0, 5), (0, 63)] + [(k, int(c)) for k in range(1, 64, 3)
                                               for c in rng.choice(64, 2, replace=False)]
        b = blocks_matrix(rng, dtype, 256, 256, b_blocks, fill=0.5)
        case.notes.append("one A block at (0, 0) in a 256-square A")
    return single_gemm(case, spgemm_desc(case, a, b, opcode=opcode))


A_LONG_BLOCKS = 600


def case_a_read_error(beat, seed):
    # A row 0 holds 600 blocks, of which only k = 0 meets a non-empty B row, so only its value
    # beat must be read and the others may be read
    kind = "must_read" if beat == 0 else "may_read_%d" % beat
    case = gemm_case("spgemm_a_slverr_%s_fp32" % kind, seed)
    rng = case.rng
    a_blocks = [(0, j) for j in range(A_LONG_BLOCKS)] + [(1, 0)]
    a = blocks_matrix(rng, FP32, 8, 4 * A_LONG_BLOCKS, a_blocks, fill=0.5)
    b = blocks_matrix(rng, FP32, 4 * A_LONG_BLOCKS, 40, [(0, 0), (0, 3), (0, 7)], fill=0.5)
    desc = spgemm_desc(case, a, b)
    bad = desc.a_values + BEAT * beat
    case.bad_reads.add(bad)
    case.line("rd_err %x" % bad)
    q = 0
    case.cpl(q, 16)
    case.enable(q)
    case.post(q, desc)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    if beat == 0:
        assert status_of(case) == READ_ERROR
    else:
        assert status_of(case) == OK and (q, 0) in case.others
        case.notes.append("A value beat %d may be read: OK or READ_ERROR at %x" % (beat, bad))
    return case


def review_cases():
    for type_field in (0, 15):
        for index, rows in enumerate(([[0, 600], [88]], [[476, 1500]], [[0, 3000, 4100]])):
            yield lambda type_field=type_field, rows=rows, index=index: \
                case_symbolic_type(type_field, rows, 1300 + 10 * index + type_field)
    yield lambda: case_one_block(SPGEMM, FP32, False, 1340)
    yield lambda: case_one_block(SYMBOLIC, FP32, False, 1340)
    yield lambda: case_one_block(SPGEMM, FP32, True, 1341)
    yield lambda: case_one_block(SPGEMM, FP64, True, 1342)
    yield lambda: case_one_block(SYMBOLIC, FP32, True, 1341)
    for index, beat in enumerate((0, 200, 550)):
        yield lambda beat=beat, index=index: case_a_read_error(beat, 1350 + index)


# the high-index cases finish in a few thousand cycles, so a hang is cut short
EXTRA_PLUSARGS = {name: " +action_limit=100000" for name in (
    "spgemm_high_index_fp32_k7fffffff_n7fffffff", "spgemm_high_index_fp64_k7ffffffe_n7ffffffd",
    "spgemm_high_index_bf16_k7ffffffb_n80000000", "spgemm_high_index_int8_k7fffffff_n7ffffffe",
    "symbolic_high_index_k7fffffff_n7fffffff")}

# the same cases again under other memory timing
SPGEMM_VARIANTS = [
    ("spgemm_fp32_61x53x47_stall50", "spgemm_fp32_61x53x47", "+rd_stall=50 +wr_stall=50"),
    ("spgemm_fp32_61x53x47_fastmem", "spgemm_fp32_61x53x47",
     "+rd_latency=0 +rd_jitter=0 +wr_latency=0 +wr_jitter=0"),
    ("spgemm_fp32_61x53x47_nointerleave", "spgemm_fp32_61x53x47",
     "+rd_interleave=0 +rd_jitter=400"),
    ("spgemm_extent_fp64_h1024_stall40", "spgemm_extent_fp64_h1024", "+rd_stall=40 +wr_stall=40"),
    ("spgemm_window_c5_132_fp32_slowwrite", "spgemm_window_c5_132_fp32",
     "+wr_latency=400 +wr_jitter=300 +wr_stall=50"),
    ("spgemm_cap_short1_fp32_stall50", "spgemm_cap_short1_fp32", "+rd_stall=50 +wr_stall=50"),
    ("symbolic_41x37x29_stall50", "symbolic_41x37x29", "+rd_stall=50 +wr_stall=50"),
    ("spgemm_mixed_stream_stall30", "spgemm_mixed_stream", "+rd_stall=30 +wr_stall=30"),
]

# the read error cases again with a memory that answers at once, so the A loader runs further ahead
REVIEW_VARIANTS = [
    ("spgemm_a_slverr_%s_fp32_fastmem" % kind, "spgemm_a_slverr_%s_fp32" % kind,
     "+rd_latency=0 +rd_jitter=0 +wr_latency=0 +wr_jitter=0")
    for kind in ("must_read", "may_read_200", "may_read_550")]
