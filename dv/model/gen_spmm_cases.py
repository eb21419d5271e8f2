"""Top-level SPMM cases of passes, long and empty A rows, narrow B and read errors."""

import numpy as np
import scipy.sparse

from gen_cases import single
from gen_commands import (command_case, cross_check, expect_ok, lazy, spmm_desc, spmm_scalars,
                          status_of)
from irz_matrix import random_pattern, random_values, to_bcsr
from irz_memory import BEAT, beats_of
from irz_model import OK, READ_ERROR, ceil4, may_read
from irz_numeric import BF16, FP32, FP64, INT8, in_bytes

# a row of 600 FP32 blocks across 2,050 column blocks runs for over a million cycles
LONG = " +action_limit=8000000 +cycle_limit=40000000"
PLUSARGS = {
    "spmm_ncols8200_fp32_row600": LONG,
    "spmm_ncols4100_fp64_row600": LONG,
}

# performance cases on one 4,096-square A; the widest runs about 2.6 million block products
PERF_SEED = 4096
PERF_SIZE = 4096
PERF_DENSITY = 0.005
PERF_AIM = 70
PERF_CASES = {
    "spmm_perf_fp32_4096": 128,
    "spmm_perf_fp32_4096_n16": 16,
    "spmm_perf_fp32_4096_ldb64": 64,
}
PERF_PLUSARGS = {
    "spmm_perf_fp32_4096": " +action_limit=16000000 +cycle_limit=40000000",
    "spmm_perf_fp32_4096_n16": " +action_limit=4000000",
    "spmm_perf_fp32_4096_ldb64": " +action_limit=8000000 +cycle_limit=40000000",
}

# the same cases again under other memory timing
VARIANTS = [
    ("spmm_fp32_row79_n128_stall40", "spmm_fp32_row79_n128",
     "+rd_stall=40 +wr_stall=40 +rd_jitter=400 +wr_jitter=300"),
    ("spmm_ncols8200_fp32_empty_rows_stall30", "spmm_ncols8200_fp32_empty_rows",
     "+rd_stall=30 +wr_stall=30 +rd_jitter=250 +wr_latency=200 +wr_jitter=200"),
    ("spmm_int8_n16_ldb130_nointerleave", "spmm_int8_n16_ldb130",
     "+rd_interleave=0 +rd_jitter=400 +wr_stall=50"),
]


# A patterns, one plan entry per block row: 0 for an empty row, a float for a
# scipy.sparse.random density over the whole row, or an int for that many blocks

def block_row_entries(rng, plan_entry, first, height, k):
    kb = ceil4(k)
    if isinstance(plan_entry, float):
        sub = scipy.sparse.random(height, k, density=plan_entry, format="coo", random_state=rng)
        sub.sum_duplicates()
        return first + sub.row.astype(np.int64), sub.col.astype(np.int64)
    chosen = np.sort(rng.choice(kb, plan_entry, replace=False)).astype(np.int64)
    sub = scipy.sparse.random(height, 4 * plan_entry, density=0.4, format="coo", random_state=rng)
    sub.sum_duplicates()
    rows = first + sub.row.astype(np.int64)
    cols = 4 * chosen[sub.col // 4] + sub.col % 4
    inside = cols < k
    rows, cols = rows[inside], cols[inside]
    # every chosen block keeps at least one entry
    missing = np.setdiff1d(chosen, cols // 4)
    rows = np.concatenate([rows, np.full(len(missing), first, dtype=np.int64)])
    cols = np.concatenate([cols, 4 * missing])
    return rows, cols


def planned_matrix(case, dtype, m, k, plan):
    assert len(plan) == ceil4(m), case.name
    rows, cols = [], []
    for index, entry in enumerate(plan):
        if entry:
            height = min(4, m - 4 * index)
            r, c = block_row_entries(case.rng, entry, 4 * index, height, k)
            rows.append(r)
            cols.append(c)
    rows = np.concatenate(rows) if rows else np.zeros(0, dtype=np.int64)
    cols = np.concatenate(cols) if cols else np.zeros(0, dtype=np.int64)
    matrix = to_bcsr(rows, cols, random_values(case.rng, dtype, len(rows)), m, k, dtype,
                     rng=case.rng)
    counts = np.diff(matrix.rowptr.astype(np.int64))
    for index, entry in enumerate(plan):
        if entry == 0:
            assert counts[index] == 0, case.name
        elif isinstance(entry, int):
            assert counts[index] == entry, (case.name, index, counts[index], entry)
    return matrix


def products(matrix, ncols):
    return matrix.nnzb * ceil4(ncols)


def timed(case, matrix, ncols):
    # PERF_CYCLES of the command, printed with the block products per cycle
    case.line("perf_rate %s %d" % (case.name, products(matrix, ncols)))


def run_planned(name, seed, dtype, m, k, plan, ncols, ldb, ldc, alpha=1.5, beta=-0.5):
    case = command_case(name, seed)
    matrix = planned_matrix(case, dtype, m, k, plan)
    c_kind = "nan" if beta == 0 else "random"
    d = spmm_desc(case, matrix, ncols, ldb, ldc, *spmm_scalars(dtype, alpha, beta), c_kind)
    d.tag = 0x5300 + seed % 256
    single(case, d)
    timed(case, matrix, ncols)
    expect_ok(case)
    case.notes.append("block rows %s, %d blocks, %d block products" %
                      (np.diff(matrix.rowptr.astype(np.int64)).tolist(), matrix.nnzb,
                       products(matrix, ncols)))
    return cross_check(case, d)


def case_spmm_perf(name):
    # every case draws the same A from the same seed, and beta is zero as in a solver
    ncols = PERF_CASES[name]
    case = command_case(name, PERF_SEED)
    rows, cols, raw = random_pattern(case.rng, PERF_SIZE, PERF_SIZE, PERF_DENSITY, FP32)
    matrix = to_bcsr(rows, cols, raw, PERF_SIZE, PERF_SIZE, FP32)
    d = spmm_desc(case, matrix, ncols, ncols, ncols, *spmm_scalars(FP32, 1.0, 0.0), "nan")
    d.tag = 0x5400 + ncols
    q = 0
    case.cpl(q, 16)
    case.post(q, d)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.line("perf_busy_aim %s %d %d" % (name, PERF_AIM, products(matrix, ncols)))
    case.wait_idle()
    case.total(q)
    expect_ok(case)
    case.notes.append("%d blocks, %d block products" % (matrix.nnzb, products(matrix, ncols)))
    return cross_check(case, d)


def perf_cases():
    for name in PERF_CASES:
        yield lazy(name, lambda name=name: case_spmm_perf(name))


# read errors

def b_beats(d, referenced):
    """Beats of dense B split into those SPMM must read and those that hold no element it reads."""
    e = in_bytes(d.dtype)
    must, span = set(), set()
    for row in range(d.k):
        start = d.dense_b + e * row * d.ldb
        span.update(beats_of(start, e * (d.ldb if row < d.k - 1 else d.n)))
        if row in referenced:
            must.update(beats_of(start, e * d.n))
    return must, span - must


def referenced_rows(matrix):
    return {4 * int(block) + kk for block in set(matrix.colidx.tolist()) for kk in range(4)
            if 4 * int(block) + kk < matrix.k}


def case_slverr(name, seed, dtype, m, k, plan, ncols, ldb, ldc, pick, beta=0.0):
    case = command_case(name, seed)
    matrix = planned_matrix(case, dtype, m, k, plan)
    c_kind = "nan" if beta == 0 else "random"
    d = spmm_desc(case, matrix, ncols, ldb, ldc, *spmm_scalars(dtype, 1.0, beta), c_kind)
    bad, expected = pick(case, d, matrix)
    case.bad_reads.add(bad)
    case.line("rd_err %x" % bad)
    single(case, d)
    timed(case, matrix, ncols)
    assert status_of(case) == expected, (case.name, status_of(case))
    assert (0, 0) not in case.others, "%s: the beat has two permitted outcomes" % case.name
    if expected == OK:
        assert not may_read(d, bad), case.name
        cross_check(case, d)
    case.notes.append("SLVERR on beat %x, expected status %d" % (bad, expected))
    return case


def pick_a_values(case, d, matrix):
    # a beat in the middle of A's values, read in mid-command
    beats = list(beats_of(d.a_values, 16 * in_bytes(d.dtype) * matrix.nnzb))
    return beats[len(beats) // 2], READ_ERROR


def pick_b_second_pass(case, d, matrix):
    # the last column block is in the second accumulator pass of every row
    row = 4 * int(matrix.colidx[matrix.nnzb // 2])
    addr = d.dense_b + in_bytes(d.dtype) * (row * d.ldb + d.n - 1)
    return addr & ~(BEAT - 1), READ_ERROR


def pick_b_unreferenced(case, d, matrix):
    referenced = referenced_rows(matrix)
    _, never = b_beats(d, referenced)
    rows = [r for r in range(d.k) if r not in referenced]
    assert rows, case.name
    row = rows[len(rows) // 2]
    start = d.dense_b + in_bytes(d.dtype) * row * d.ldb
    beat = next(b for b in beats_of(start, in_bytes(d.dtype) * d.n) if b in never)
    return beat, OK


def pick_b_past_ncols(case, d, matrix):
    # a beat of a referenced row that holds only columns at or above n
    referenced = sorted(referenced_rows(matrix))
    _, never = b_beats(d, set(referenced))
    row = referenced[len(referenced) // 2]
    start = d.dense_b + in_bytes(d.dtype) * row * d.ldb
    beat = next(b for b in beats_of(start, in_bytes(d.dtype) * d.ldb) if b in never)
    return beat, OK


def pick_c_old(case, d, matrix):
    # old C of an empty row, which is read only because beta is not zero
    o = 8 if d.dtype == FP64 else 4
    counts = np.diff(matrix.rowptr.astype(np.int64))
    row = 4 * int(np.flatnonzero(counts == 0)[0]) + 1
    return (d.dense_c + o * (row * d.ldc + d.n // 2)) & ~(BEAT - 1), READ_ERROR


# the cases

def blocker_cases():
    yield lazy("spmm_ncols8200_fp32_empty_rows", lambda: run_planned(
        "spmm_ncols8200_fp32_empty_rows", 6101, FP32, 24, 29, [0, 0.3, 0, 0.35, 0.25, 0],
        8200, 8200, 8200, alpha=1.5, beta=-0.5))
    yield lazy("spmm_ncols4100_fp64_empty_rows", lambda: run_planned(
        "spmm_ncols4100_fp64_empty_rows", 6102, FP64, 23, 30, [0, 0.3, 0.25, 0, 0.35, 0],
        4100, 4100, 4100, alpha=-0.75, beta=1.25))
    yield lazy("spmm_ncols8200_fp32_row600", lambda: run_planned(
        "spmm_ncols8200_fp32_row600", 6103, FP32, 15, 2403, [5, 600, 0, 0.002],
        8200, 8200, 8200, alpha=1.0, beta=0.0))
    yield lazy("spmm_ncols4100_fp64_row600", lambda: run_planned(
        "spmm_ncols4100_fp64_row600", 6104, FP64, 16, 2401, [0, 7, 600, 0.003],
        4100, 4100, 4100, alpha=0.5, beta=-2.0))


def spmm_set_cases():
    yield lambda: run_planned("spmm_fp32_row79_n128", 6111, FP32, 32, 4096,
                              [0.005] * 6 + [79, 0], 128, 128, 128)
    yield lambda: run_planned("spmm_bf16_row600_n16_ldb130", 6112, BF16, 14, 2403,
                              [600, 0, 79, 0.004], 16, 130, 19, alpha=-1.0, beta=0.0)
    yield lambda: run_planned("spmm_int8_row79_n130_ldb130", 6113, INT8, 12, 400,
                              [79, 0, 40], 130, 130, 133, alpha=1.0, beta=1.0)
    yield lambda: run_planned("spmm_fp64_n1_ldb64", 6114, FP64, 19, 37, [0.3, 0, 0.2, 0.4, 0.25],
                              1, 64, 1, alpha=2.0, beta=0.5)
    yield lambda: run_planned("spmm_fp32_n5_ldb128", 6115, FP32, 21, 45,
                              [0, 0.3, 0.2, 0.4, 0.25, 0], 5, 128, 7, alpha=-1.5, beta=0.0)
    yield lambda: run_planned("spmm_int8_n16_ldb130", 6116, INT8, 26, 33,
                              [0.3, 0.3, 0, 0.2, 0.4, 0.25, 0.3], 16, 130, 16, alpha=1.0,
                              beta=-1.0)
    yield lambda: run_planned("spmm_bf16_n16_ldb64", 6117, BF16, 17, 50,
                              [0.2, 0.3, 0, 0.2, 0.4], 16, 64, 18, alpha=0.25, beta=2.0)
    yield lambda: run_planned("spmm_fp64_n128_ldb128", 6118, FP64, 10, 61, [0.1, 0, 0.3],
                              128, 128, 128, alpha=1.0, beta=-1.0)
    yield lambda: run_planned("spmm_fp32_n130_ldb130", 6119, FP32, 9, 70, [0.2, 0.15, 0.3],
                              130, 130, 130, alpha=0.5, beta=0.0)
    yield lambda: run_planned("spmm_int8_no_blocks", 6120, INT8, 13, 21, [0, 0, 0, 0], 37, 40,
                              41, alpha=3.0, beta=-1.0)
    yield lambda: run_planned("spmm_fp32_one_block_ncols8200", 6121, FP32, 16, 9, [0, 0, 1, 0],
                              8200, 8200, 8203, alpha=1.0, beta=0.5)
    yield lambda: case_slverr("spmm_fp32_slverr_a_values", 6131, FP32, 20, 300,
                              [0.02, 40, 0, 0.03, 30], 64, 64, 64, pick_a_values)
    yield lambda: case_slverr("spmm_ncols8200_fp32_slverr_b_pass1", 6132, FP32, 12, 30,
                              [0.3, 0, 0.3], 8200, 8200, 8200, pick_b_second_pass)
    yield lambda: case_slverr("spmm_fp32_slverr_b_unreferenced", 6133, FP32, 12, 120,
                              [6, 0, 9], 64, 64, 64, pick_b_unreferenced)
    yield lambda: case_slverr("spmm_bf16_slverr_b_past_ncols", 6134, BF16, 12, 40,
                              [0.3, 0.2, 0], 16, 130, 16, pick_b_past_ncols)
    yield lambda: case_slverr("spmm_fp64_slverr_c_old", 6135, FP64, 12, 20, [0.3, 0, 0.4], 70,
                              70, 72, pick_c_old, beta=0.5)


def spmm_cases():
    yield from blocker_cases()
    yield from spmm_set_cases()
