"""Top-level cases of command starts and kills at the unit boundaries, and of reset release."""

import numpy as np

from gen_cases import ONE, TYPES, place_bcsr, random_matrix, small_spmv, spmv_desc
from gen_commands import (SPARSE_X, SPARSE_Y, bcsr_blocks, convert_values, csr_matrix,
                          default_alpha, nonzero_count, old_y, output_at, sparse_output,
                          spmm_desc, spmm_scalars, to_bcsr_desc, to_csr_desc, vector_desc)
from gen_spgemm import big_spgemm, small_gemm, spgemm_desc
from irz_case import Q_CPL_WRITE, Q_SEQ, Q_STATUS, Q_WORD_MASK, Case, queue_reg
from irz_matrix import Bcsr, random_pattern, random_values, to_bcsr
from irz_model import (ABORTED, ALL_OPCODES, AXPY, DOT, OK, SPGEMM, SPMM, SYMBOLIC, Descriptor,
                       Outcome, QueueState, descriptor_faults, output_regions)
from irz_numeric import BF16, FP32, FP64, INT8, encode_scalar, in_numpy, out_bytes

REG_ID = 0x000
REG_STATUS = 0x008
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_ERR_STATUS = 0x020
REG_PERF_CYCLES_LO = 0x040
Q_ENABLE = 0x00
Q_WEIGHT = 0x04
Q_HEAD = 0x14
Q_TAIL = 0x18
Q_CPL_SIZE = 0x28
Q_CPL_READ = 0x30
ID_VALUE = 0x495A0100

# the abort write lands from the cycle after the doorbell to 40 cycles later
SWEEP_OFFSETS = range(41)
PENDING_OFFSETS = range(9)

WRITE_HOLD_CASE = "abort_write_hold_axpy_fp64"
PLUSARGS = {WRITE_HOLD_CASE: "+rd_latency=12 +rd_jitter=0 +wr_latency=10 +wr_jitter=0"}


def boundary_case(name, seed):
    return Case(name, seed, build=ALL_OPCODES)


def statuses(case, q):
    return [words[1] >> 16 & 0xF for words, _ in case.records[q]]


# small commands of every kind

def empty_spmv(case, dtype, tag, alpha=None, beta=0):
    # one row without blocks, so two row pointers are read, and y only when beta is not zero
    k = int(case.rng.integers(1, 40))
    matrix = Bcsr(1, k, dtype, np.zeros(2, dtype=np.uint64), np.zeros(0, dtype=np.uint32),
                  np.zeros(0, dtype=in_numpy(dtype)))
    return spmv_desc(case, matrix, alpha=ONE[dtype] if alpha is None else alpha, beta=beta,
                     tag=tag)


def empty_variant(case, index, tag):
    # types, alpha of either sign and beta zero or not, so y is +0, -0 or beta y_old
    dtype = TYPES[index % 4]
    alpha = encode_scalar(dtype, -3 if dtype == INT8 else -1.0) if index % 3 == 1 else None
    beta = encode_scalar(dtype, 2 if dtype == INT8 else 0.5) if index % 3 == 2 else 0
    return empty_spmv(case, dtype, tag, alpha, beta)


def empty_variants(case, count, first_tag):
    return [empty_variant(case, index, first_tag + index) for index in range(count)]


def small_spmm(case, dtype, tag):
    matrix = random_matrix(case, dtype, int(case.rng.integers(3, 20)),
                           int(case.rng.integers(3, 20)), 0.4)
    ncols = int(case.rng.integers(1, 40))
    d = spmm_desc(case, matrix, ncols, ncols + 3, ncols + 1, *spmm_scalars(dtype, 1.5, -0.5))
    d.tag = tag
    return d


def small_to_bcsr(case, dtype, tag):
    csr, _ = csr_matrix(case.rng, dtype, int(case.rng.integers(3, 30)),
                        int(case.rng.integers(3, 30)), 0.3)
    d = to_bcsr_desc(case, csr, bcsr_blocks(csr) + 2)
    d.tag = tag
    return d


def small_to_csr(case, dtype, tag):
    matrix = convert_values(case.rng, dtype, random_matrix(case, dtype,
                                                           int(case.rng.integers(3, 30)),
                                                           int(case.rng.integers(3, 30)), 0.3))
    d = to_csr_desc(case, matrix, nonzero_count(matrix) + 2)
    d.tag = tag
    return d


def small_vector(case, opcode, dtype, tag, length=None):
    length = length or int(case.rng.integers(1, 300))
    x = random_values(case.rng, dtype, length)
    y = random_values(case.rng, dtype, length) if opcode == DOT else old_y(case, dtype, length)
    d = vector_desc(case, opcode, dtype, x, y, alpha=default_alpha(dtype))
    d.tag = tag
    return d


def small_command(case, kind, dtype, tag):
    if kind == "spmv":
        return small_spmv(case, dtype, tag)
    if kind == "spmm":
        return small_spmm(case, dtype, tag)
    if kind in ("spgemm", "symbolic"):
        return small_gemm(case, dtype, tag, SPGEMM if kind == "spgemm" else SYMBOLIC)
    if kind == "to_bcsr":
        return small_to_bcsr(case, dtype, tag)
    if kind == "to_csr":
        return small_to_csr(case, dtype, tag)
    return small_vector(case, DOT if kind == "dot" else AXPY, dtype, tag)


KINDS = ("spmv", "spmm", "spgemm", "symbolic", "to_bcsr", "to_csr", "dot", "axpy")


# commands that finish at once

def case_start_after_empty_same_queue():
    case = boundary_case("start_after_empty_spmv_same_queue", 9001)
    q = 3
    case.cpl(q, 16)
    tag = 0x1000
    for group in range(2):
        case.comment("the group is pending before the queue is enabled, so each empty SPMV "
                     "starts right after a command")
        for index in range(4):
            kind = KINDS[4 * group + index]
            case.post(q, small_command(case, kind, TYPES[(group + index) % 4], tag))
            case.post(q, empty_variant(case, 4 * group + index, tag + 1))
            tag += 0x10
        case.enable(q)
        case.settle()
        case.wait_records(q)
        case.enable(q, False)
    case.comment("one more command behind the last empty one")
    case.post(q, small_spmv(case, FP32, tag))
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    assert statuses(case, q) == [OK] * 17, statuses(case, q)
    return case


def case_start_after_empty_other_queue():
    case = boundary_case("start_after_empty_spmv_other_queue", 9002)
    busy, empty = 5, 9
    case.cpl(busy, 16)
    case.cpl(empty, 16)
    tag = 0x2000
    for group in range(2):
        case.comment("queue %d holds commands and queue %d empty SPMVs, which alternate at "
                     "weight 1" % (busy, empty))
        for index in range(4):
            kind = KINDS[4 * group + index]
            case.post(busy, small_command(case, kind, TYPES[(group + index) % 4], tag + index))
        for desc in empty_variants(case, 4, tag + 0x10):
            case.post(empty, desc)
        case.enable(busy)
        case.enable(empty)
        case.settle()
        case.wait_records(busy)
        case.wait_records(empty)
        case.enable(busy, False)
        case.enable(empty, False)
        tag += 0x100
    case.comment("the empty queue first, then a command of the other queue right behind it")
    for desc in empty_variants(case, 2, tag):
        case.post(empty, desc)
    case.post(busy, small_spmv(case, FP64, tag + 0x10))
    case.enable(empty)
    case.enable(busy)
    case.settle()
    case.wait_records(busy)
    case.wait_records(empty)
    case.wait_idle()
    case.total(busy)
    case.total(empty)
    assert statuses(case, busy) == [OK] * 9 and statuses(case, empty) == [OK] * 10
    return case


def case_empty_back_to_back():
    case = boundary_case("empty_spmv_back_to_back", 9003)
    q, others = 0, (4, 7, 12)
    case.cpl(q, 16)
    case.comment("eight empty SPMVs committed while the queue is enabled")
    case.enable(q)
    for desc in empty_variants(case, 8, 0x3000):
        case.post(q, desc)
    case.settle()
    case.wait_records(q)
    case.comment("eight more pending before the enable, so they run with no gap")
    case.enable(q, False)
    for desc in empty_variants(case, 8, 0x3100):
        case.post(q, desc)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.comment("two on each of four queues, which take turns")
    for other in others:
        case.cpl(other, 8)
    case.enable(q, False)
    for index, desc in enumerate(empty_variants(case, 8, 0x3200)):
        case.post(((q,) + others)[index % 4], desc)
    for queue in (q,) + others:
        case.enable(queue)
    case.settle()
    for queue in (q,) + others:
        case.wait_records(queue)
    case.comment("a command with data after them")
    case.post(q, small_spmv(case, BF16, 0x3300, m=37, k=29))
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    for queue in (q,) + others:
        case.total(queue)
    assert all(s == OK for queue in (q,) + others for s in statuses(case, queue))
    return case


# kill in the first cycles of a command

def sweep_command(case, kind, dtype, tag, index):
    # CONVERT alternates its direction from one abort offset to the next
    if kind == "convert":
        return (small_to_csr if index % 2 else small_to_bcsr)(case, dtype, tag)
    return small_command(case, kind, dtype, tag)


def expect_race(case, q):
    # the command's own outcome is first, so its outputs are checked when it completed
    done = case.queues.step(case.bad_reads, case.bad_writes)
    assert done is not None and done.queue == q, "the victim did not run first"
    assert done.outcome.status == OK, (case.name, done.outcome.status)
    done.outcome.other = Outcome(status=ABORTED)
    case.expect(done)


def case_abort_sweep(kind, seed):
    case = boundary_case("abort_sweep_%s" % kind, seed)
    victim, follow = 2, 11
    case.cpl(victim, 16)
    case.cpl(follow, 16)
    case.enable(victim)
    case.notes.append("abort written 0 to %d cycles after the doorbell, then 0 to %d cycles after "
                      "the enable of a queue with one more descriptor pending"
                      % (SWEEP_OFFSETS[-1], PENDING_OFFSETS[-1]))
    tag = 0x4000
    for offset in SWEEP_OFFSETS:
        dtype = TYPES[offset % 4]
        case.comment("abort %d cycles after the doorbell" % offset)
        case.post(follow, sweep_command(case, kind, TYPES[(offset + 1) % 4], tag + 1, offset + 1))
        case.post(victim, sweep_command(case, kind, dtype, tag, offset))
        case.line("delay %d" % offset)
        expect_race(case, victim)
        case.abort(victim)
        case.enable(follow)
        case.settle()
        case.wait_records(victim)
        case.wait_records(follow)
        case.enable(follow, False)
        tag += 2
    case.enable(victim, False)
    for offset in PENDING_OFFSETS:
        dtype = TYPES[offset % 4]
        case.comment("abort %d cycles after the enable, one descriptor pending" % offset)
        case.post(follow, sweep_command(case, kind, dtype, tag + 2, offset + 1))
        case.post(victim, sweep_command(case, kind, dtype, tag, offset))
        case.post(victim, sweep_command(case, kind, TYPES[(offset + 2) % 4], tag + 1, offset + 1))
        case.enable(victim)
        case.line("delay %d" % offset)
        expect_race(case, victim)
        case.abort(victim)
        case.enable(follow)
        case.settle()
        case.wait_records(victim)
        case.wait_records(follow)
        case.enable(follow, False)
        case.enable(victim, False)
        tag += 3
    case.wait_idle()
    case.total(victim)
    case.total(follow)
    runs = len(SWEEP_OFFSETS) + len(PENDING_OFFSETS)
    assert len(case.records[victim]) == len(SWEEP_OFFSETS) + 2 * len(PENDING_OFFSETS)
    assert statuses(case, follow) == [OK] * runs, statuses(case, follow)
    return case


def case_abort_write_hold():
    # both ready signals of write port 0 are held from its first data AW, so its staging buffer
    # fills with a burst cut part way when the abort lands; the committed bursts leave after the hold
    case = boundary_case(WRITE_HOLD_CASE, 9021)
    q = 0
    length = 2048
    case.cpl(q, 16)
    case.enable(q)
    d = vector_desc(case, AXPY, FP64, random_values(case.rng, FP64, length),
                    old_y(case, FP64, length), alpha=encode_scalar(FP64, 1.5))
    d.tag = 0x3901
    case.line("wr_hold 0 1600")
    case.line("arm held aw 0")
    case.post(q, d)
    case.line("wait_event held 300")
    case.abort(q, running=True)
    case.wait_records(q)
    case.line("delay 50")
    case.apb_read(queue_reg(q, Q_STATUS), 0x1, 0x001F0103)
    case.comment("the port writes normally after the hold")
    follow = small_vector(case, AXPY, FP64, 0x3902, 300)
    case.post(q, follow)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    assert statuses(case, q) == [ABORTED, OK], statuses(case, q)
    return case


# reset

def reset_model(case, cycles):
    # descriptors committed before a reset get no record and their outputs are undefined
    case.line("reset %d" % cycles)
    queues = case.queues
    for state in queues.queues:
        for _, desc in state.pending:
            case.undefined += output_regions(desc)
    queues.queues = [QueueState() for _ in queues.queues]
    queues.pointer = len(queues.queues) - 1
    queues.served = None


def check_queue_cleared(case, q):
    case.apb_read(REG_STATUS, 0, 0xFFF1)
    case.apb_read(queue_reg(q, Q_STATUS), 0)
    case.apb_read(queue_reg(q, Q_SEQ), 0)
    case.apb_read(queue_reg(q, Q_HEAD), 0)
    case.apb_read(queue_reg(q, Q_TAIL), 0)
    case.apb_read(queue_reg(q, Q_WORD_MASK), 0)
    case.apb_read(queue_reg(q, Q_CPL_WRITE), 0)
    case.apb_read(queue_reg(q, Q_ENABLE), 0)


def case_reset_release_ports():
    case = boundary_case("reset_release_ports", 9101)
    q = 7
    case.comment("the first read starts in the cycle rst_ni rises and waits for the release")
    case.apb_read(REG_ID, ID_VALUE)
    case.apb_read(queue_reg(q, Q_WEIGHT), 1)

    # registers changed before each reset, then read from the given cycle after rst_ni rises
    plan = [(10, 4), (1, 4), (2, 0), (10, 1), (3, 2), (10, 3), (5, 5), (1, 6)]
    for number, (low, wait) in enumerate(plan):
        case.apb_write(queue_reg(q, Q_WEIGHT), 2 + number)
        case.apb_write(REG_IRQ_ENABLE, 0x10000 | 1 << number)
        case.apb_write(queue_reg(q, Q_CPL_SIZE), 4 + number)
        case.apb_write(queue_reg(q, Q_CPL_READ), 1)
        case.apb_write(queue_reg(q, 0x80), 0x1234_0000 | number)
        case.apb_read(queue_reg(q, Q_WORD_MASK), 1)
        first = ("the first cycle after reset" if wait == 4 else
                 "%d cycles after rst_ni rises" % wait)
        case.comment("rst_ni low for %d cycles, then an access from %s" % (low, first))
        case.line("reset %d" % low)
        if wait:
            case.line("delay %d" % wait)
        reads = [(queue_reg(q, Q_WEIGHT), 1), (REG_IRQ_ENABLE, 0), (queue_reg(q, Q_CPL_SIZE), 0),
                 (queue_reg(q, Q_CPL_READ), 0), (queue_reg(q, Q_WORD_MASK), 0), (REG_ID, ID_VALUE)]
        shift = number % len(reads)
        for addr, value in reads[shift:] + reads[:shift]:
            case.apb_read(addr, value)

    case.comment("a write in the first cycle after reset, read back")
    case.line("reset 4")
    case.line("delay 4")
    case.apb_write(queue_reg(q, Q_WEIGHT), 13)
    case.apb_read(queue_reg(q, Q_WEIGHT), 13)
    case.apb_read(REG_PERF_CYCLES_LO, 0)

    case.comment("a window write in the first cycle after reset, and a descriptor that runs")
    case.line("reset 10")
    case.line("delay 4")
    desc = small_spmv(case, FP32, 0x5101, m=21, k=19)
    case.post(q, desc)
    case.cpl(q, 16)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    assert statuses(case, q) == [OK]
    return case


def sparse_vector_victim(case, opcode, dtype, tag):
    # zeros in memory that the image leaves empty; runs far longer than the reset delay
    length = 1000000
    d = Descriptor(opcode=opcode, dtype=dtype, m=length, tag=tag).set(x=SPARSE_X)
    if opcode == DOT:
        d.dot_y = SPARSE_Y
        d.result = output_at(case, 8)
    else:
        d.y = sparse_output(case, SPARSE_Y, length * out_bytes(dtype))
        d.alpha = default_alpha(dtype)
    return d


def sparse_spmm_victim(case, dtype, tag):
    matrix = random_matrix(case, dtype, 64, 64, 0.5)
    ncols = 2048
    d = Descriptor(opcode=SPMM, dtype=dtype, tag=tag, m=64, k=64, n=ncols, ldb=ncols, ldc=ncols)
    d.a_rowptr, d.a_colidx, d.a_values = place_bcsr(case, matrix)
    d.a_nnz = matrix.nnzb
    size = 64 * ncols * out_bytes(dtype)
    d.set(dense_b=SPARSE_X, dense_c=sparse_output(case, SPARSE_Y, size),
          alpha=spmm_scalars(dtype, 1.0, 0.0)[0], beta=0)
    return d


def reset_victim(case, kind, dtype, tag):
    if kind == "spmm":
        return sparse_spmm_victim(case, dtype, tag)
    if kind == "symbolic":
        a, b = big_spgemm(case, FP32, tag)
        return spgemm_desc(case, a, b, opcode=SYMBOLIC, tag=tag)
    if kind == "convert_csr_bcsr4":
        csr, _ = csr_matrix(case.rng, dtype, 3000, 3000, 0.005)
        d = to_bcsr_desc(case, csr, 2048)
    elif kind == "convert_bcsr4_csr":
        rows, cols, raw = random_pattern(case.rng, 1200, 1200, 0.005, dtype)
        d = to_csr_desc(case, to_bcsr(rows, cols, raw, 1200, 1200, dtype), 4096)
    else:
        return sparse_vector_victim(case, DOT if kind == "dot" else AXPY, dtype, tag)
    d.tag = tag
    return d


def post_unrun(case, q, desc):
    # committed and never run by the model, which only tracks its sequence number
    assert not descriptor_faults(desc, ALL_OPCODES)
    case.line("post %x " % q + " ".join("%08x" % w for w in desc.words()))
    case.regions += output_regions(desc)
    case.queues.queues[q].pending.append((case.queues.queues[q].seq, desc))
    case.queues.queues[q].seq += 1


RESET_PLAN = {
    # kind: (type, cycles from the doorbell to the reset, cycles low, wait after release)
    "spmm": (FP32, 3000, 10, 4),
    "symbolic": (FP32, 700, 3, 0),
    "convert_csr_bcsr4": (BF16, 1500, 10, 4),
    "convert_bcsr4_csr": (FP64, 1500, 1, 2),
    "dot": (INT8, 2500, 10, 4),
    "axpy": (FP64, 2500, 2, 0),
}


def follow_kind(kind):
    return {"convert_csr_bcsr4": "to_bcsr", "convert_bcsr4_csr": "to_csr"}.get(kind, kind)


def case_reset_mid(kind, seed):
    case = boundary_case("reset_mid_%s" % kind, seed)
    dtype, delay, low, wait = RESET_PLAN[kind]
    q, waiting = 6, 13
    case.cpl(q, 16)
    case.cpl(waiting, 16)
    case.enable(q)
    case.comment("the running command, one pending behind it and one on a disabled queue")
    post_unrun(case, q, reset_victim(case, kind, dtype, 0x6000))
    case.post(q, small_command(case, follow_kind(kind), dtype, 0x6001))
    case.post(waiting, small_command(case, "spmv", FP32, 0x6002))
    case.line("delay %d" % delay)
    reset_model(case, low)
    if wait:
        case.line("delay %d" % wait)
    case.comment("every queue is empty again and nothing is running")
    check_queue_cleared(case, q)
    check_queue_cleared(case, waiting)
    case.apb_read(REG_ERR_STATUS, 0)
    case.apb_read(REG_IRQ_STATUS, 0)
    case.comment("fresh commands on the same queue and on the other one")
    case.cpl(q, 16)
    case.cpl(waiting, 8)
    case.post(q, small_command(case, follow_kind(kind), TYPES[(dtype + 1) % 4], 0x6100))
    case.post(waiting, small_command(case, follow_kind(kind), dtype, 0x6101))
    case.post(q, small_command(case, "spmv", dtype, 0x6102))
    case.enable(q)
    case.enable(waiting)
    case.settle()
    case.wait_records(q)
    case.wait_records(waiting)
    case.wait_idle()
    case.apb_read(queue_reg(q, Q_SEQ), 2)
    case.total(q)
    case.total(waiting)
    assert statuses(case, q) == [OK, OK] and statuses(case, waiting) == [OK]
    case.notes.append("descriptors committed before the reset expect no record")
    return case


def boundary_cases():
    yield case_start_after_empty_same_queue
    yield case_start_after_empty_other_queue
    yield case_empty_back_to_back
    for seed, kind in enumerate(("spmv", "spgemm", "convert", "dot"), 9011):
        yield lambda kind=kind, seed=seed: case_abort_sweep(kind, seed)
    yield case_abort_write_hold
    yield case_reset_release_ports
    for seed, kind in enumerate(RESET_PLAN, 9111):
        yield lambda kind=kind, seed=seed: case_reset_mid(kind, seed)
