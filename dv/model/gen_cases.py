#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from irz_case import (FULL, Q_CPL_WRITE, Q_DOORBELL, Q_SEQ, Q_STATUS, Q_WINDOW, Q_WORD_MASK,
                      REG_ERR_CLEAR, REG_ERR_STATUS, REG_IRQ_STATUS, Case, queue_reg)
from irz_matrix import Bcsr, random_pattern, random_values, to_bcsr, to_bits
from irz_memory import BEAT, beats_of
from irz_model import (ALL_OPCODES, DEFAULT_BUILD, AXPY, BAD_DESCRIPTOR, CONVERT, DOT, FLAG_IRQ, OK,
                       READ_ERROR, SPGEMM, SPMM, SPMV, SYMBOLIC, Descriptor, Engine, ceil4,
                       descriptor_faults)
from irz_numeric import (BF16, FP32, FP64, INT8, TYPE_NAMES, encode_scalar, in_bytes, in_numpy,
                         out_bytes)

TYPES = (FP64, FP32, BF16, INT8)
ONE = {t: encode_scalar(t, 1) for t in TYPES}
NAN_OUT = {FP64: 0x7FF4000000000001, FP32: 0x7FA00001, BF16: 0x7FA00001, INT8: 0x7FA00001}


def out_numpy(dtype):
    return np.uint64 if dtype == FP64 else np.uint32


# operand placement

def place_bcsr(case, matrix):
    rowptr = case.place(matrix.rowptr.astype("<u8").tobytes())
    colidx = case.place(matrix.colidx.astype("<u4").tobytes(), align=4 if matrix.nnzb else BEAT)
    values = case.place(matrix.values.astype(np.dtype(matrix.values.dtype).newbyteorder("<")).tobytes())
    return rowptr, colidx, values


def place_vector(case, dtype, raw):
    return case.place(np.asarray(raw).astype(np.dtype(in_numpy(dtype)).newbyteorder("<")).tobytes())


def random_matrix(case, dtype, m, k, density):
    rows, cols, raw = random_pattern(case.rng, m, k, density, dtype)
    return to_bcsr(rows, cols, raw, m, k, dtype, rng=case.rng)


def y_initial(case, dtype, m, kind):
    if kind == "nan":
        raw = np.full(m, NAN_OUT[dtype], dtype=out_numpy(dtype))
    elif dtype == INT8:
        raw = case.rng.integers(-1000, 1000, m).astype(np.int32).view(np.uint32)
    else:
        raw = case.rng.standard_normal(m)
        raw = raw.astype(np.float64).view(np.uint64) if dtype == FP64 \
            else raw.astype(np.float32).view(np.uint32)
    return raw.astype(np.dtype(out_numpy(dtype)).newbyteorder("<")).tobytes()


def spmv_desc(case, matrix, x_raw=None, alpha=None, beta=0, y_kind="random", tag=0, flags=0,
              x_addr=None, y_old=None):
    dtype, m, k = matrix.dtype, matrix.m, matrix.k
    rowptr, colidx, values = place_bcsr(case, matrix)
    if x_addr is None:
        if x_raw is None:
            x_raw = random_values(case.rng, dtype, k)
        x_addr = place_vector(case, dtype, x_raw)
    initial = y_initial(case, dtype, m, y_kind) if y_old is None \
        else np.asarray(y_old).astype(np.dtype(out_numpy(dtype)).newbyteorder("<")).tobytes()
    y = case.output(m * out_bytes(dtype), initial)
    return Descriptor(opcode=SPMV, dtype=dtype, tag=tag, flags=flags, m=m, k=k, a_rowptr=rowptr,
                      a_colidx=colidx, a_values=values, a_nnz=matrix.nnzb).set(
        x=x_addr, y=y, alpha=ONE[dtype] if alpha is None else alpha, beta=beta)


def single(case, desc, q=0, ring=16):
    case.cpl(q, ring)
    case.enable(q)
    case.post(q, desc)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    return case


def tagged(index):
    return 0x100 + index


# directed cases

def hand_matrix(dtype, entries, m=4, k=4):
    rows = [r for r, _, _ in entries]
    cols = [c for _, c, _ in entries]
    raw = np.array([v for _, _, v in entries], dtype=in_numpy(dtype))
    return to_bcsr(rows, cols, raw, m, k, dtype)


HAND_ONE = 0x3F800000
HAND_NEAR = 0x3F800800


def hand_case_inputs(kind):
    one, near = HAND_ONE, HAND_NEAR
    if kind == "hand":
        rows = [[0xBF800000, near, 0, 0], [0, 0, 0, 0x3A83126F], [0x4B800000, one, one, 0],
                [0, 0, 0, 0xC0E00000]]
        x = [one, near, 0x40400000, 0x3F000000]
        return rows, x, 0x40000000, 0x3F000000, [one, 0x40000000, 0x40400000, 0x40800000]
    if kind == "nan_inf":
        inf, ninf, big, snan = 0x7F800000, 0xFF800000, 0x7F7FFFFF, 0x7F800001
        rows = [[one, 0, inf, 0], [0, snan, 0, 0], [big, big, 0, 0], [inf, ninf, 0, 0]]
        return rows, [0x40000000, one, 0, 0x3F000000], one, 0, [0x7FC00001] * 4
    rows = [[one, one, 0, 0], [0x80000000, 0x80000000, 0, 0], [0x80000000, 0, 0, 0], [0, 0, 0, one]]
    return rows, [one, 0xBF800000, 0x40000000, 0x80000000], 0xBF800000, 0x80000000, [0x7FC00001] * 4


def case_spmv_directed(kind):
    case = Case("spmv_%s_fp32_4x4" % kind, {"hand": 1, "nan_inf": 2, "cancel": 3}[kind])
    rows, x, alpha, beta, y_old = hand_case_inputs(kind)
    entries = [(r, c, rows[r][c]) for r in range(4) for c in range(4)]
    matrix = to_bcsr([e[0] for e in entries], [e[1] for e in entries],
                     np.array([e[2] for e in entries], dtype=np.uint32), 4, 4, FP32)
    desc = spmv_desc(case, matrix, x_raw=np.array(x, dtype=np.uint32), alpha=alpha, beta=beta,
                     y_old=np.array(y_old, dtype=np.uint32), tag=0x4A11)
    case.desc = desc
    return single(case, desc)


# spmv coverage

def case_spmv_random(dtype, m, k, density, seed, alpha=None, beta=0, name=None, y_kind="random"):
    name = name or "spmv_%s_%dx%d" % (TYPE_NAMES[dtype], m, k)
    case = Case(name, seed)
    matrix = random_matrix(case, dtype, m, k, density)
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta, y_kind=y_kind))


def scalars(dtype, alpha, beta):
    return encode_scalar(dtype, alpha), encode_scalar(dtype, beta)


def case_spmv_beta_zero_nan(dtype, negative):
    sign = "neg" if negative else "pos"
    case = Case("spmv_beta0%s_nan_%s" % (sign, TYPE_NAMES[dtype]), 20 + dtype + 4 * negative)
    matrix = random_matrix(case, dtype, 23, 19, 0.3)
    beta = encode_scalar(dtype, -0.0 if negative and dtype != INT8 else 0.0)
    alpha = encode_scalar(dtype, 3 if dtype == INT8 else -1.25)
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta, y_kind="nan"))


def case_spmv_alpha_beta(dtype):
    case = Case("spmv_alpha_beta_%s" % TYPE_NAMES[dtype], 30 + dtype)
    matrix = random_matrix(case, dtype, 30, 27, 0.25)
    alpha, beta = scalars(dtype, *((-3, 7) if dtype == INT8 else (0.75, -1.5)))
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta))


def case_spmv_dims(dtype, m, k, seed):
    case = Case("spmv_dim_%s_m%d_k%d" % (TYPE_NAMES[dtype], m, k), seed)
    matrix = random_matrix(case, dtype, m, k, 0.5)
    alpha, beta = scalars(dtype, *((2, -1) if dtype == INT8 else (1.0, 0.5)))
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta))


def case_spmv_empty_rows():
    case = Case("spmv_empty_rows_fp32", 40)
    rng = case.rng
    rows = np.array([5, 5, 6, 17, 18, 19])
    cols = np.array([0, 9, 3, 2, 14, 15])
    matrix = to_bcsr(rows, cols, random_values(rng, FP32, 6), 30, 17, FP32, rng=rng)
    alpha, beta = scalars(FP32, 1.0, 2.0)
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta))


def case_spmv_all_empty():
    case = Case("spmv_no_blocks_fp64", 41)
    matrix = Bcsr(9, 9, FP64, np.zeros(4, dtype=np.uint64), np.zeros(0, dtype=np.uint32),
                  np.zeros(0, dtype=np.uint64))
    alpha, beta = scalars(FP64, 1.0, -0.5)
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta))


def case_spmv_one_block(dtype):
    case = Case("spmv_one_block_%s" % TYPE_NAMES[dtype], 42 + dtype)
    rng = case.rng
    rows, cols = np.meshgrid(np.arange(4, 8), np.arange(8, 12), indexing="ij")
    matrix = to_bcsr(rows.ravel(), cols.ravel(), random_values(rng, dtype, 16), 13, 14, dtype, rng=rng)
    return single(case, spmv_desc(case, matrix))


def case_spmv_dense(dtype, size):
    case = Case("spmv_dense_%s_%d" % (TYPE_NAMES[dtype], size), 50 + dtype)
    matrix = random_matrix(case, dtype, size, size, 1.0)
    return single(case, spmv_desc(case, matrix))


def case_spmv_long_rows(dtype, m, k, density, seed):
    case = Case("spmv_long_rows_%s_%dx%d" % (TYPE_NAMES[dtype], m, k), seed)
    matrix = random_matrix(case, dtype, m, k, density)
    alpha, beta = scalars(dtype, *((1, 1) if dtype == INT8 else (1.0, 1.0)))
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta))


def case_spmv_cancel_rows(dtype):
    case = Case("spmv_cancel_%s" % TYPE_NAMES[dtype], 60 + dtype)
    rng = case.rng
    m, k = 12, 16
    rows, cols, raw = [], [], []
    x = np.zeros(k)
    x[:] = np.round(rng.standard_normal(k) * 4)
    x[x == 0] = 1
    for i in range(m):
        j = rng.choice(k, 4, replace=False)
        v = np.round(rng.standard_normal(2) * 8) + 1
        # a x pairs (v0, v1, -v0, -v1) over matching x entries give an exact zero sum
        x[j[2]] = x[j[0]]
        x[j[3]] = x[j[1]]
        rows += [i] * 4
        cols += list(j)
        raw += [v[0], v[1], -v[0], -v[1]]
    order = np.lexsort((cols, rows))
    rows, cols = np.array(rows)[order], np.array(cols)[order]
    raw = to_bits(dtype, np.array(raw)[order])
    key = rows * k + cols
    _, first = np.unique(key, return_index=True)
    matrix = to_bcsr(rows[first], cols[first], raw[first], m, k, dtype, rng=rng)
    desc = spmv_desc(case, matrix, x_raw=to_bits(dtype, x),
                     alpha=encode_scalar(dtype, -1 if dtype != INT8 else 1))
    case.notes.append("many rows sum to exactly zero; duplicate picks keep the first entry")
    return single(case, desc)


def special_values(dtype):
    if dtype == FP64:
        return [0x0000000000000001, 0x000FFFFFFFFFFFFF, 0x8000000000000003, 0x7FF0000000000000,
                0xFFF0000000000000, 0x7FF8000000000000, 0x7FF0000000000001, 0x7FEFFFFFFFFFFFFF,
                0x0000000000000000, 0x8000000000000000, 0x3FF0000000000000, 0xC000000000000000]
    if dtype == FP32:
        return [0x00000001, 0x007FFFFF, 0x80000003, 0x7F800000, 0xFF800000, 0x7FC00000,
                0x7F800001, 0x7F7FFFFF, 0x00000000, 0x80000000, 0x3F800000, 0xC0000000]
    return [0x0001, 0x007F, 0x8003, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0x7F7F, 0x0000, 0x8000,
            0x3F80, 0xC000]


def case_spmv_special(dtype, flavour, seed):
    case = Case("spmv_special_%s_%s" % (flavour, TYPE_NAMES[dtype]), seed)
    rng = case.rng
    pool = np.array(special_values(dtype), dtype=in_numpy(dtype))
    m, k = 17, 18
    rows, cols, _ = random_pattern(rng, m, k, 0.35, dtype)
    if flavour == "mixed":
        raw = pool[rng.integers(0, len(pool), len(rows))]
        x = pool[rng.integers(0, len(pool), k)]
    elif flavour == "subnormal":
        raw = pool[rng.choice([0, 1, 2, 10, 11], len(rows))]
        x = pool[rng.choice([0, 1, 2, 10, 11], k)]
    else:
        raw = pool[rng.choice([7, 10, 11], len(rows))]
        x = pool[rng.choice([7, 10, 11], k)]
    matrix = to_bcsr(rows, cols, raw, m, k, dtype, rng=rng)
    return single(case, spmv_desc(case, matrix, x_raw=x, alpha=encode_scalar(dtype, 1.0),
                                  beta=encode_scalar(dtype, 1.0)))


def case_spmv_int8_wrap():
    case = Case("spmv_wrap_int8", 70)
    rng = case.rng
    m, k = 8, 2048
    rows = np.repeat(np.arange(m), k)
    cols = np.tile(np.arange(k), m)
    raw = np.where(rows % 2 == 0, -128, 127).astype(np.int8)
    matrix = to_bcsr(rows, cols, raw, m, k, INT8, rng=rng)
    x = np.full(k, -128, dtype=np.int8)
    alpha, beta = scalars(INT8, 0x7FFF, 0x12345)
    return single(case, spmv_desc(case, matrix, x_raw=x, alpha=alpha, beta=beta))


def case_spmv_high_index(dtype, k, seed):
    case = Case("spmv_high_index_%s_k%x" % (TYPE_NAMES[dtype], k), seed)
    rng = case.rng
    m = 7
    kb = ceil4(k)
    block_cols = [kb - 1, kb - 2, kb - 5, kb - 300, kb - 301]
    rows, cols = [], []
    for i in range(m):
        for block in rng.choice(block_cols, 3, replace=False):
            for kk in range(4):
                col = 4 * int(block) + kk
                if col < k:
                    rows.append(i)
                    cols.append(col)
    raw = random_values(rng, dtype, len(rows))
    matrix = to_bcsr(rows, cols, raw, m, k, dtype, rng=rng)

    # only the x beats of the touched block columns are listed
    e = in_bytes(dtype)
    x_addr = 0x0000_4000_0000_0000
    for block in sorted(set(int(b) for b in matrix.colidx)):
        for beat in beats_of(x_addr + 4 * block * e, 4 * e):
            case.garbage(beat, BEAT)
        count = min(4, k - 4 * block)
        case.put(x_addr + 4 * block * e, random_values(rng, dtype, count).tobytes())
        if count < 4:
            nan = {FP64: 0x7FF0000000000001, FP32: 0x7F800001, BF16: 0x7F81, INT8: 0x7F}[dtype]
            pad = np.full(4 - count, nan, dtype=in_numpy(dtype))
            case.put(x_addr + (4 * block + count) * e, pad.tobytes())
    desc = spmv_desc(case, matrix, x_addr=x_addr, alpha=encode_scalar(dtype, 1),
                     beta=encode_scalar(dtype, 1))
    return single(case, desc)


def case_spmv_clip(dtype):
    case = Case("spmv_clip_m5_%s" % TYPE_NAMES[dtype], 80 + dtype)
    matrix = random_matrix(case, dtype, 5, 6, 0.7)
    alpha, beta = scalars(dtype, *((1, 2) if dtype == INT8 else (1.0, 2.0)))
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta))


# malformed metadata

def fixed_matrix(case, dtype=FP32):
    # hand-picked so that each fault below gives exactly one error
    colidx = np.array([0, 1, 3, 4, 6, 2, 0, 5, 7], dtype=np.uint32)
    rowptr = np.array([0, 2, 2, 5, 6, 6, 8, 9], dtype=np.uint64)
    values = random_values(case.rng, dtype, 16 * 9)
    return Bcsr(27, 30, dtype, rowptr, colidx, values)


def case_bad_metadata(kind):
    case = Case("spmv_bad_%s" % kind, 90 + len(kind))
    matrix = fixed_matrix(case)
    nnz = matrix.nnzb
    if kind == "rowptr_first":
        matrix.rowptr[0] = 1
    elif kind == "rowptr_decrease":
        # row 2 then starts at entry 1, whose index 1 still sorts below 3 4 6
        matrix.rowptr[2] = 1
    elif kind == "rowptr_last":
        matrix.rowptr[7] = 8
    elif kind == "colidx_range":
        matrix.colidx[4] = 8
    elif kind == "colidx_order":
        matrix.colidx[3] = 1
    desc = spmv_desc(case, matrix)
    desc.a_nnz = nnz
    outcome = Engine().run(desc, case.model.copy())
    assert len(outcome.errors) == 1, (kind, outcome.errors)
    case.notes.append("expected error %d at %x" % (outcome.status, outcome.err_addr))
    return single(case, desc)


# descriptor check

def bad_descriptors(case):
    matrix = random_matrix(case, FP32, 8, 8, 0.5)
    good = spmv_desc(case, matrix)
    good.reserved = 0xDEADBEEF
    good.flags = 0xFFFFFFFE
    variants = []

    def variant(label, **fields):
        d = Descriptor(**good.__dict__)
        d.set(**fields)
        variants.append((label, d))

    variant("opcode 0", opcode=0)
    variant("opcode 8", opcode=8)
    variant("opcode ff", opcode=0xFF)
    variant("opcode 0x11 aliases spmv in the record", opcode=0x11)
    variant("type 4", dtype=4)
    variant("type f", dtype=0xF)
    variant("m 0", m=0)
    variant("k 0", k=0)
    variant("m above 2^31", m=(1 << 31) + 1)
    variant("k above 2^31", k=0xFFFFFFFF)
    variant("nnzb above 2^32", a_nnz=(1 << 32) + 1)
    variant("rowptr misaligned", a_rowptr=good.a_rowptr + 4)
    variant("colidx misaligned", a_colidx=good.a_colidx + 2)
    variant("values misaligned", a_values=good.a_values + 32)
    variant("x misaligned", x=good.x + 8)
    variant("y misaligned", y=good.y + 4)
    variant("y past 2^64", y=(1 << 64) - 64, m=17)
    variant("y past 2^64, m at the limit", y=(1 << 64) - (1 << 20), m=1 << 31)
    for opcode in sorted(set(ALL_OPCODES) - DEFAULT_BUILD):
        variant("opcode %d, valid but not in this build" % opcode, opcode=opcode, n=4, ldb=4,
                ldc=4, b_colidx=good.x, b_values=good.x, b_nnz=1, c_colidx=good.y,
                c_values=good.y, cap=1)
        assert descriptor_faults(variants[-1][1], ALL_OPCODES) == []
    for label, desc in variants:
        assert descriptor_faults(desc) != [], label
    return good, variants


def case_bad_descriptor():
    case = Case("spmv_bad_descriptor", 100)
    good, variants = bad_descriptors(case)
    q = 4
    case.cpl(q, 8)
    case.enable(q)
    for index, (label, desc) in enumerate(variants):
        desc.tag = tagged(index)
        case.comment(label)
        case.post(q, desc)
        case.settle()
        case.wait_records(q)
        if index == 0:
            case.line("delay 20")
            case.apb_read(REG_ERR_STATUS, 0x11 | (q << 8), 0xFFF)
            case.apb_read(queue_reg(q, Q_STATUS), 0x2, 0x3)
            case.apb_write(REG_ERR_CLEAR, 0)
            case.apb_read(REG_ERR_STATUS, 0, 0x1)
        case.resume(q)
    case.comment("the base descriptor with reserved words and flags set runs normally")
    good.tag = 0x600D
    case.post(q, good)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    assert all(w[0][1] >> 16 & 0xF == BAD_DESCRIPTOR for w in case.records[q][:-1])
    assert case.records[q][-1][0][1] >> 16 & 0xF == OK
    return case


def case_write_error():
    case = Case("spmv_write_error_fp64", 101)
    matrix = random_matrix(case, FP64, 40, 12, 0.4)
    desc = spmv_desc(case, matrix)
    bad = desc.y + BEAT * 3
    case.bad_writes.add(bad)
    case.line("wr_err %x" % bad)
    return single(case, desc)


# queues and errors

def small_spmv(case, dtype, tag, m=None, k=None):
    m = m or int(case.rng.integers(1, 30))
    k = k or int(case.rng.integers(1, 30))
    matrix = random_matrix(case, dtype, m, k, 0.4)
    alpha, beta = scalars(dtype, *((2, 1) if dtype == INT8 else (1.5, -1.0)))
    return spmv_desc(case, matrix, alpha=alpha, beta=beta, tag=tag)


def case_weights():
    case = Case("queue_weights_mixed", 110)
    plan = {0: (1, 4), 3: (2, 5), 9: (3, 6), 15: (15, 3)}
    for q, (weight, _) in plan.items():
        case.cpl(q, 8 + q)
        case.weight(q, weight)
    case.line("irqen %x" % (1 << 9))
    index = 0
    for q, (_, count) in plan.items():
        for number in range(count):
            dtype = TYPES[(q + number) % 4]
            flags = FLAG_IRQ if q == 9 and number == count - 1 else 0
            desc = small_spmv(case, dtype, tagged(index))
            desc.flags = flags
            case.post(q, desc)
            index += 1
    for q in plan:
        case.enable(q)
    case.settle()
    for q in plan:
        case.wait_records(q)
    case.wait_idle()
    case.line("delay 20")
    case.line("irq_expect 1")
    case.apb_write(REG_IRQ_STATUS, 0xFFFFFFFF)
    case.line("delay 20")
    case.line("irq_expect 0")
    for q in plan:
        case.apb_read(queue_reg(q, Q_SEQ), plan[q][1])
        case.total(q)
    return case


def case_read_error_abort():
    case = Case("queue_read_error_abort", 120)
    faulty, other = 2, 7
    case.cpl(faulty, 16)
    case.cpl(other, 16)
    case.enable(faulty)

    matrix = random_matrix(case, FP32, 256, 2048, 0.02)
    first = spmv_desc(case, matrix, tag=0xE001)
    bad = first.a_values + BEAT * (matrix.nnzb // 2)
    case.bad_reads.add(bad)
    case.line("rd_err %x" % bad)
    case.post(faulty, first)
    second = small_spmv(case, FP32, 0xE002)
    case.post(faulty, second)

    case.comment("queue %d stays disabled, so its descriptors stay pending" % other)
    pending = [small_spmv(case, TYPES[i], 0xA000 + i) for i in range(3)]
    for desc in pending:
        case.post(other, desc)
    case.line("delay 100")
    case.abort(other)
    case.settle()
    case.wait_records(other)
    case.wait_records(faulty)
    case.line("delay 50")
    case.apb_read(queue_reg(faulty, Q_STATUS), 0x00010002, 0x001F0003)
    case.apb_read(queue_reg(other, Q_STATUS), 0x0, 0x001F0003)

    case.resume(faulty)
    case.settle()
    case.wait_records(faulty)
    case.enable(other)
    case.post(other, small_spmv(case, BF16, 0xA100))
    case.settle()
    case.wait_records(other)
    case.wait_idle()
    case.total(faulty)
    case.total(other)
    statuses = [w[1] >> 16 & 0xF for w, _ in case.records[faulty]]
    assert statuses == [READ_ERROR, OK], statuses
    return case


def big_spmv(case, tag):
    # 8,192 value beats, so an abort 100 cycles after dispatch finds it running
    rows = np.repeat(np.arange(64), 256)
    cols = np.tile(np.arange(0, 4096, 16), 64) + np.repeat(np.arange(64) % 4, 256)
    rows = np.concatenate([rows + 0, rows + 0])
    cols = np.concatenate([cols, cols + 4096])
    raw = random_values(case.rng, FP32, len(rows))
    matrix = to_bcsr(rows, cols, raw, 64, 8192, FP32)
    return spmv_desc(case, matrix, tag=tag)


def case_abort_running():
    case = Case("queue_abort_running", 130)
    q = 5
    case.cpl(q, 16)
    case.enable(q)
    case.post(q, big_spmv(case, 0xB001))
    case.post(q, small_spmv(case, FP64, 0xB002))
    case.line("delay 100")
    case.abort(q, running=True)
    case.wait_records(q)
    case.line("delay 50")
    case.apb_read(queue_reg(q, Q_STATUS), 0x1, 0x001F0103)
    case.post(q, small_spmv(case, INT8, 0xB003))
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    case.notes.append("the running command is killed and the pending one never touches memory")
    return case


def case_abort_pending():
    case = Case("queue_abort_pending", 131)
    q, runner = 6, 1
    case.cpl(q, 16)
    case.cpl(runner, 16)
    for i in range(5):
        case.post(q, small_spmv(case, TYPES[i % 4], 0xC000 + i))
    case.apb_read(queue_reg(q, Q_STATUS), 0x00050000, 0x001F0103)
    case.abort(q)
    case.wait_records(q)
    case.line("delay 50")
    case.comment("a doorbell after the abort is a fresh descriptor")
    case.enable(q)
    case.post(q, small_spmv(case, FP32, 0xC100))
    case.enable(runner)
    case.post(runner, small_spmv(case, FP64, 0xC200))
    case.settle()
    case.wait_records(q)
    case.wait_records(runner)
    case.wait_idle()
    case.apb_read(queue_reg(q, Q_SEQ), 6)
    case.total(q)
    case.total(runner)
    return case


def case_ring_full_drop():
    case = Case("queue_ring_full_drop", 140)
    q = 11
    case.cpl(q, 32)
    for i in range(8):
        case.post(q, small_spmv(case, TYPES[i % 4], 0xD000 + i))
    case.apb_read(queue_reg(q, Q_STATUS), 0x00080000, 0x001F0103)

    case.comment("window writes to a full ring are dropped and set the drop flag")
    ninth = small_spmv(case, FP32, 0xD008)
    words = ninth.words()
    for index in range(4):
        case.apb_write(queue_reg(q, Q_WINDOW + 4 * index), words[index], 1)
    case.apb_read(queue_reg(q, Q_STATUS), 0x00080100, 0x001F0103)
    case.apb_read(queue_reg(q, Q_WORD_MASK), 0)
    case.apb_write(queue_reg(q, Q_DOORBELL), 0, 1)
    case.apb_read(queue_reg(q, Q_STATUS), 0x00080000, 0x001F0103)

    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.wait_idle()

    case.comment("half a descriptor, then the other half: both doorbells are refused")
    decoy = small_spmv(case, INT8, 0xDBAD)
    decoy_words = decoy.words()
    for index in range(16):
        case.apb_write(queue_reg(q, Q_WINDOW + 4 * index), decoy_words[index], 0)
    case.apb_read(queue_reg(q, Q_WORD_MASK), 0x0000FFFF)
    case.apb_write(queue_reg(q, Q_DOORBELL), 0, 1)
    case.apb_read(queue_reg(q, Q_WORD_MASK), 0)
    for index in range(16, 32):
        case.apb_write(queue_reg(q, Q_WINDOW + 4 * index), words[index], 0)
    case.apb_write(queue_reg(q, Q_DOORBELL), 0, 1)
    case.apb_read(queue_reg(q, Q_SEQ), 8)

    case.comment("the full retry commits once")
    case.post(q, ninth)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.apb_read(queue_reg(q, Q_SEQ), 9)
    case.total(q)
    return case


def case_cpl_ring_full():
    case = Case("queue_cpl_ring_full", 150)
    q = 12
    case.cpl(q, 4)
    for i in range(8):
        case.post(q, small_spmv(case, TYPES[i % 4], 0xF000 + i, m=9, k=9))
    case.enable(q)
    case.comment("no record is consumed here, so three records fill the ring of four")
    case.line("delay 20000")
    case.apb_read(queue_reg(q, Q_CPL_WRITE), 3, 0xFFFF)
    case.apb_read(queue_reg(q, Q_STATUS), 0x00050001, 0x001F0003)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.apb_read(queue_reg(q, Q_CPL_WRITE), 0, 0xFFFF)
    case.total(q)
    case.notes.append("the host consumes records only inside wait_records")
    return case


def case_reset():
    case = Case("queue_reset_mid_traffic", 160)
    before, after = 8, 10
    case.cpl(before, 16)
    case.enable(before)
    victims = [big_spmv(case, 0x9000), small_spmv(case, FP32, 0x9001)]
    for desc in victims:
        case.post(before, desc)
    case.line("delay 200")
    case.line("reset 10")
    case.apb_read(0x0000, 0x495A0100)
    case.apb_read(queue_reg(before, Q_STATUS), 0, FULL)
    case.apb_read(queue_reg(before, Q_SEQ), 0)
    case.apb_read(queue_reg(before, 0x04), 1)

    # reset discards the queue, so its descriptors owe no record and their outputs are undefined
    for desc in victims:
        case.undefined += [(desc.y, desc.m * out_bytes(desc.dtype))]
    case.queues.queues[before].pending = []
    case.notes.append("queue %x descriptors committed before the reset expect no record" % before)

    case.cpl(after, 16)
    case.enable(after)
    for i in range(3):
        case.post(after, small_spmv(case, TYPES[i], 0x9100 + i))
    case.settle()
    case.wait_records(after)
    case.wait_idle()
    case.total(after)
    return case


# performance

def case_perf():
    case = Case("spmv_perf_fp32_8192", 8192)
    rows, cols, raw = random_pattern(case.rng, 8192, 8192, 0.005, FP32)
    matrix = to_bcsr(rows, cols, raw, 8192, 8192, FP32)
    desc = spmv_desc(case, matrix, tag=0x8192)
    useful = Engine.spmv_useful_beats(desc, case.model)
    q = 0
    case.cpl(q, 16)
    case.post(q, desc)
    case.line("perf_begin spmv_perf_fp32_8192")
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.line("perf_end spmv_perf_fp32_8192 %d 80" % useful)
    case.wait_idle()
    case.total(q)
    case.notes.append("nnzb %d, useful read beats %d" % (matrix.nnzb, useful))
    return case


def spmv_cases():
    for kind in ("hand", "nan_inf", "cancel"):
        yield lambda kind=kind: case_spmv_directed(kind)
    for dtype in TYPES:
        yield lambda dtype=dtype: case_spmv_random(dtype, 37, 45, 0.2, 10 + dtype,
                                                   *scalars(dtype, *((5, -2) if dtype == INT8 else
                                                                     (1.25, 0.5))))
        yield lambda dtype=dtype: case_spmv_beta_zero_nan(dtype, False)
        if dtype != INT8:
            yield lambda dtype=dtype: case_spmv_beta_zero_nan(dtype, True)
        yield lambda dtype=dtype: case_spmv_alpha_beta(dtype)
        yield lambda dtype=dtype: case_spmv_one_block(dtype)
        yield lambda dtype=dtype: case_spmv_clip(dtype)
        yield lambda dtype=dtype: case_spmv_cancel_rows(dtype)
        yield lambda dtype=dtype: case_spmv_dense(dtype, 32 if dtype != FP64 else 24)
    dims = [(1, 1), (1, 5), (5, 1), (5, 5), (4, 4), (9, 10), (10, 11), (11, 9), (13, 7), (7, 13),
            (2, 3), (3, 2)]
    for index, (m, k) in enumerate(dims):
        dtype = TYPES[index % 4]
        yield lambda m=m, k=k, dtype=dtype, index=index: case_spmv_dims(dtype, m, k, 200 + index)
    yield lambda: case_spmv_dims(FP32, 1, 1, 250)
    yield lambda: case_spmv_dims(BF16, 5, 5, 251)
    yield case_spmv_empty_rows
    yield case_spmv_all_empty
    yield lambda: case_spmv_long_rows(FP32, 4, 4096, 0.9, 300)
    yield lambda: case_spmv_long_rows(FP64, 8, 3000, 0.5, 301)
    yield lambda: case_spmv_long_rows(BF16, 4, 6000, 0.3, 302)
    yield case_spmv_int8_wrap
    for dtype, seed in ((FP32, 400), (FP64, 401), (BF16, 402)):
        for flavour in ("mixed", "subnormal", "huge"):
            yield lambda dtype=dtype, seed=seed, flavour=flavour: \
                case_spmv_special(dtype, flavour, seed + 10 * len(flavour))
    yield lambda: case_spmv_high_index(FP32, (1 << 31) - 2, 500)
    yield lambda: case_spmv_high_index(FP64, 1 << 31, 501)
    yield lambda: case_spmv_high_index(INT8, (1 << 31) - 1, 502)
    yield lambda: case_spmv_high_index(BF16, (1 << 31) - 3, 503)
    for kind in ("rowptr_first", "rowptr_decrease", "rowptr_last", "colidx_range", "colidx_order"):
        yield lambda kind=kind: case_bad_metadata(kind)
    yield case_bad_descriptor
    yield case_write_error


def queue_cases():
    yield case_weights
    yield case_read_error_abort
    yield case_abort_running
    yield case_abort_pending
    yield case_ring_full_drop
    yield case_cpl_ring_full
    yield case_reset


DIRECTED = ("spmv_hand_fp32_4x4", "spmv_nan_inf_fp32_4x4", "spmv_cancel_fp32_4x4")


def write_list(path, lines, names, kept_first=False):
    kept = []
    if os.path.exists(path):
        with open(path) as old:
            kept = [line for line in old if line.split() and line.split()[0] not in names]
    with open(path, "w") as out:
        out.writelines(kept + lines if kept_first else lines + kept)


def write_lists(folder, names, perf_names, variants):
    import gen_boundary
    import gen_cover
    import gen_spgemm
    import gen_race
    import gen_spmm_cases
    import gen_stress
    lines = []
    for seed, name in enumerate(names, 1):
        root = "dv/tests/cases" if name in DIRECTED else "build/cases"
        # performance targets are stated for a memory without ready stalls
        quiet = " +rd_stall=0 +wr_stall=0" if name.startswith("spmv_perf") else ""
        quiet += gen_spgemm.EXTRA_PLUSARGS.get(name, "")
        quiet += " " + gen_cover.PLUSARGS[name] if name in gen_cover.PLUSARGS else ""
        quiet += " " + gen_boundary.PLUSARGS[name] if name in gen_boundary.PLUSARGS else ""
        quiet += gen_spmm_cases.PLUSARGS.get(name, "")
        quiet += " " + gen_stress.PLUSARGS[name] if name in gen_stress.PLUSARGS else ""
        quiet += " " + gen_race.PLUSARGS[name] if name in gen_race.PLUSARGS else ""
        lines.append("%s +case=%s/%s +seed=%d%s\n" % (name, root, name, seed, quiet))
    for seed, (name, case_name, plusargs) in enumerate(variants, len(names) + 1):
        lines.append("%s +case=build/cases/%s +seed=%d %s\n" % (name, case_name, seed, plusargs))
    write_list(os.path.join(folder, "top_tests.txt"), lines,
               set(names) | {name for name, _, _ in variants})
    lines = ["%s +case=build/cases/%s +seed=%d +rd_stall=0 +wr_stall=0%s\n" %
             (name, name, seed, gen_spmm_cases.PERF_PLUSARGS.get(name, ""))
             for seed, name in enumerate(perf_names, 1)]
    write_list(os.path.join(folder, "perf_tests.txt"), lines, set(perf_names), kept_first=True)


_SHARED = {}


class Unwanted(Exception):
    pass


def _wanted_only(init):
    # a maker of a case outside --only stops at its Case, before its model runs
    def checked(self, name, *args, **kwargs):
        if _SHARED.get("only") and name not in _SHARED["only"]:
            raise Unwanted(name)
        init(self, name, *args, **kwargs)
    return checked


def _share(makers, only, out):
    _SHARED.update(makers=makers, only=only, out=out)


def _make(index):
    try:
        case = _SHARED["makers"][index]()
    except Unwanted as unwanted:
        return unwanted.args[0], False
    if _SHARED["only"] and case.name not in _SHARED["only"]:
        return case.name, False
    case.write(_SHARED["out"])
    return case.name, True


def main():
    parser = argparse.ArgumentParser(description="write top-level cases")
    parser.add_argument("--out", default="build/cases")
    parser.add_argument("--perf", action="store_true", help="also write the performance cases")
    parser.add_argument("--only", default=None,
                        help="comma-separated case names, of either list; no other case is made")
    parser.add_argument("--lists", default=None,
                        help="folder for top_tests.txt and perf_tests.txt "
                             "(implies every case)")
    args = parser.parse_args()

    import gen_boundary
    import gen_commands
    import gen_cover
    import gen_race
    import gen_spgemm
    import gen_spmm_cases
    import gen_stream
    import gen_stress
    only = set(args.only.split(",")) if args.only else None
    Case.__init__ = _wanted_only(Case.__init__)
    makers = list(spmv_cases()) + list(queue_cases())
    perf = []
    if args.perf or args.lists or only:
        makers.append(case_perf)
        perf.append(gen_spgemm.case_spgemm_perf)
        perf += list(gen_commands.perf_cases())
        perf += gen_stream.stream_perf_cases()
        perf += list(gen_spmm_cases.perf_cases())
    makers += list(gen_spgemm.spgemm_cases())
    makers += list(gen_commands.command_cases())
    makers += list(gen_cover.cover_cases())
    makers += list(gen_stream.stream_cases())
    makers += list(gen_stress.stress_cases())
    makers += list(gen_race.race_cases())
    makers += list(gen_boundary.boundary_cases())
    makers += list(gen_spmm_cases.spmm_cases())
    names, perf_names, written = [], [], 0
    start = time.time()
    everything = makers + perf
    # every case seeds its own generator, so the cases are made in parallel
    jobs = max(1, min(len(everything), int(os.environ.get("GEN_JOBS", os.cpu_count() or 1))))
    context = multiprocessing.get_context("fork")
    with context.Pool(jobs, initializer=_share, initargs=(everything, only, args.out)) as pool:
        made = pool.imap(_make, range(len(everything)), chunksize=1)
        for index, (name, was_written) in enumerate(made):
            if index >= len(makers):
                perf_names.append(name)
            else:
                names.append(name)
            written += was_written
    every = names + perf_names
    assert len(set(every)) == len(every), "case names repeat"
    unknown = sorted((only or set()) - set(every))
    assert not unknown, "no case named %s" % " ".join(unknown)
    if args.lists:
        write_lists(args.lists, names, perf_names,
                    gen_spgemm.SPGEMM_VARIANTS + gen_commands.COMMAND_VARIANTS +
                    gen_spgemm.REVIEW_VARIANTS + gen_spmm_cases.VARIANTS)
    print("%d cases in %s (%.1f s)" % (written, args.out, time.time() - start))


if __name__ == "__main__":
    main()
