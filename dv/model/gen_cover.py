"""Directed top-level cases for cover points that the other cases leave unhit."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_cases import TYPES, big_spmv, random_matrix, scalars, single, small_spmv, spmv_desc
from gen_commands import spmm_desc, spmm_scalars
from irz_case import (FULL, Q_CPL_WRITE, Q_STATUS, REG_ERR_STATUS, REG_IRQ_STATUS, Case,
                      queue_reg)
from irz_memory import BEAT
from irz_model import (ALL_OPCODES, BAD_DESCRIPTOR, FLAG_IRQ, OK, READ_ERROR, descriptor_faults)
from irz_numeric import FP32, FP64, INT8, BF16, out_bytes

Q_CONTROL = 0x0C
REG_ERR_ADDR_LO = 0x024
REG_ERR_ADDR_HI = 0x028
RECORD_ERROR = 9
GLOBAL_RESET_VALUES = ((0x000, 0x495A0100), (0x004, 0x04240810), (0x008, 0), (0x010, 0),
                       (0x014, 0), (0x020, 0), (0x024, 0), (0x028, 0), (0x02C, 0), (0x040, 0),
                       (0x044, 0), (0x048, 0), (0x04C, 0))

# cases that need memory settings of their own
PLUSARGS = {
    "queue_abort_record_in_flight": "+wr_latency=20000 +wr_jitter=0",
    "queue_reset_record_in_flight": "+wr_latency=20000 +wr_jitter=0",
    "spmv_big_fp32_slow_memory": "+rd_latency=3000 +rd_jitter=0",
    "spmv_beta_fp32_slow_memory": "+rd_latency=3000 +rd_jitter=0 +rd_stall=0",
    "queue_reset_data_write_in_flight": "+wr_latency=20000 +wr_jitter=0",
}
LARGE_RING = 0x0000_4000_0000_0000


def case_global_reset_values():
    case = Case("reg_reset_global_all", 2001)
    case.comment("every global register, performance counts included, before any command")
    for addr, value in GLOBAL_RESET_VALUES:
        case.apb_read(addr, value)
    q = 9
    case.cpl(q, 16)
    case.enable(q)
    case.post(q, small_spmv(case, FP32, 0x2001))
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    return case


def case_abort_halted_resume():
    case = Case("queue_abort_halted_resume", 2002)
    q = 3
    case.cpl(q, 16)
    case.enable(q)
    bad = small_spmv(case, FP32, 0x2100)
    bad.m = 0
    assert descriptor_faults(bad)
    case.post(q, bad)
    case.settle()
    case.wait_records(q)
    case.comment("the halted queue holds two descriptors")
    for index in range(2):
        case.post(q, small_spmv(case, TYPES[index], 0x2101 + index))
    case.line("delay 200")
    case.apb_read(queue_reg(q, Q_STATUS), 0x00020002, 0x001F0003)
    case.comment("abort and resume written together: the abort wins")
    case.apb_write(queue_reg(q, Q_CONTROL), 3)
    for done in case.queues.abort(q):
        case.expect(done)
    case.wait_records(q)
    case.line("delay 50")
    case.apb_read(queue_reg(q, Q_STATUS), 0x1, 0x001F0003)
    case.post(q, small_spmv(case, INT8, 0x2103))
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    statuses = [words[1] >> 16 & 0xF for words, _ in case.records[q]]
    assert statuses[0] == BAD_DESCRIPTOR and statuses[-1] == OK, statuses
    return case


def case_abort_ring_of_one():
    case = Case("queue_abort_ring_of_one", 2003)
    q, other = 6, 10
    case.cpl(q, 1)
    case.enable(q)
    for index in range(2):
        case.post(q, small_spmv(case, TYPES[index], 0x2200 + index))
    case.comment("a ring of one never has a free slot, so the abort stays in ABORTING")
    case.line("delay 500")
    case.line("abort %x" % q)
    case.line("delay 500")
    case.apb_read(queue_reg(q, Q_STATUS), 0x00020003, 0x001F0003)
    case.line("post_expect_err %x " % q +
              " ".join("%08x" % w for w in small_spmv(case, FP64, 0x2210).words()))
    case.apb_read(queue_reg(q, Q_STATUS), 0x00020003, 0x001F0103)
    case.comment("only a reset leaves ABORTING, and it discards the descriptors without records")
    case.line("reset 10")
    case.queues.queues[q].pending = []
    case.apb_read(queue_reg(q, Q_STATUS), 0, FULL)
    case.cpl(other, 16)
    case.enable(other)
    case.post(other, small_spmv(case, BF16, 0x2220))
    case.settle()
    case.wait_records(other)
    case.wait_idle()
    case.total(q)
    case.total(other)
    assert case.totals[q] == 0
    return case


def case_disable_pending():
    case = Case("queue_disable_pending", 2004)
    q = 2
    case.cpl(q, 16)
    case.enable(q)
    case.post(q, big_spmv(case, 0x2300))
    case.settle()
    later = [small_spmv(case, TYPES[index], 0x2301 + index) for index in range(2)]
    for desc in later:
        case.post(q, desc)
    case.line("delay 100")
    case.comment("disable while the first command runs and two wait")
    case.enable(q, False)
    case.line("delay 30000")
    case.apb_read(queue_reg(q, Q_STATUS), 0x00020000, 0x001F0003)
    case.apb_read(queue_reg(q, Q_CPL_WRITE), 1, 0xFFFF)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    return case


def case_cpl_full_skip():
    case = Case("queue_cpl_full_skip", 2005)
    full, other = 12, 13
    case.cpl(full, 4)
    case.cpl(other, 16)
    for index in range(6):
        case.post(full, small_spmv(case, TYPES[index % 4], 0x2400 + index, m=9, k=9))
    for index in range(3):
        case.post(other, small_spmv(case, TYPES[index], 0x2410 + index, m=9, k=9))
    case.enable(full)
    case.comment("no record is consumed, so queue %d stops with three records" % full)
    case.line("delay 20000")
    case.apb_read(queue_reg(full, Q_CPL_WRITE), 3, 0xFFFF)
    case.comment("queue %d runs past the full ring" % other)
    case.enable(other)
    case.line("delay 20000")
    case.apb_read(queue_reg(other, Q_CPL_WRITE), 3, 0xFFFF)
    case.apb_read(queue_reg(full, Q_STATUS), 0x00030001, 0x001F0003)
    case.settle()
    case.wait_records(full)
    case.wait_records(other)
    case.wait_idle()
    case.total(full)
    case.total(other)
    return case


def case_sixteen_queues():
    case = Case("queue_sixteen_mixed_weights", 2006)
    for q in range(16):
        case.cpl(q, 4)
        case.weight(q, q % 15 + 1)
    for q in range(16):
        for index in range(2):
            case.post(q, small_spmv(case, TYPES[(q + index) % 4], 0x2500 + 2 * q + index,
                                    m=5 + q, k=7))
    for q in range(16):
        case.enable(q)
    case.settle()
    for q in range(16):
        case.wait_records(q)
    case.wait_idle()
    for q in range(16):
        case.total(q)
    return case


def case_read_decerr():
    case = Case("spmv_read_decerr_fp32", 2007)
    matrix = random_matrix(case, FP32, 40, 64, 0.3)
    desc = spmv_desc(case, matrix)
    bad = desc.a_values + BEAT * (matrix.nnzb // 2)
    case.bad_reads.add(bad)
    case.line("rd_decerr %x" % bad)
    single(case, desc, q=14)
    assert case.records[14][0][0][1] >> 16 & 0xF == READ_ERROR
    return case


def case_record_error():
    case = Case("spmv_record_error", 2008)
    q = 7
    ring = case.cpl(q, 16)
    case.line("irqen 1ffff")
    case.enable(q)
    case.line("wr_err %x 1" % ring)
    case.post(q, small_spmv(case, FP32, 0x2600))
    case.settle()
    case.wait_records(q)
    case.line("delay 20")
    case.apb_read(REG_ERR_STATUS, 0x1 | RECORD_ERROR << 4 | q << 8, 0xFF1)
    case.apb_read(REG_ERR_ADDR_LO, ring & FULL)
    case.apb_read(REG_ERR_ADDR_HI, ring >> 32)
    case.apb_read(REG_IRQ_STATUS, 1 << 16, 0x1FFFF)
    case.line("irq_expect 1")
    case.comment("the record error does not halt the queue")
    case.post(q, small_spmv(case, BF16, 0x2601))
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    return case


def case_irq_masked():
    case = Case("spmv_irq_masked", 2009)
    q = 4
    case.cpl(q, 16)
    case.line("irqen %x" % (1 << q))
    case.enable(q)
    desc = small_spmv(case, FP64, 0x2700)
    desc.flags = FLAG_IRQ
    case.post(q, desc)
    case.settle()
    case.wait_records(q)
    case.line("delay 20")
    case.line("irq_expect 1")
    case.line("irqen 0")
    case.line("delay 10")
    case.line("irq_expect 0")
    case.apb_read(REG_IRQ_STATUS, 1 << q, 0x1FFFF)
    case.apb_write(REG_IRQ_STATUS, 1 << q)
    case.apb_read(REG_IRQ_STATUS, 0, 0x1FFFF)
    case.wait_idle()
    case.total(q)
    return case


def case_reset_record_in_flight():
    # B responses take 20,000 cycles, so the reset lands while the record waits for its B
    case = Case("queue_reset_record_in_flight", 2010)
    q, after = 1, 2
    case.cpl(q, 16)
    case.enable(q)
    victim = small_spmv(case, FP32, 0x2800)
    case.post(q, victim)
    case.line("delay 30000")
    case.line("reset 10")
    case.queues.queues[q].pending = []
    case.undefined.append((victim.y, victim.m * out_bytes(victim.dtype)))
    case.apb_read(0x0000, 0x495A0100)
    case.cpl(after, 16)
    case.enable(after)
    case.post(after, small_spmv(case, INT8, 0x2801))
    case.settle()
    case.wait_records(after)
    case.wait_idle()
    case.total(q)
    case.total(after)
    assert case.totals[q] == 0
    return case


def case_abort_record_in_flight():
    # the abort finds the record issued, so the command keeps its status
    case = Case("queue_abort_record_in_flight", 2011)
    q = 5
    case.cpl(q, 16)
    case.enable(q)
    case.post(q, small_spmv(case, FP32, 0x2900))
    case.settle()
    case.line("delay 30000")
    case.line("abort %x" % q)
    case.wait_records(q)
    case.line("delay 50")
    case.apb_read(queue_reg(q, Q_STATUS), 0x1, 0x001F0003)
    case.wait_idle()
    case.total(q)
    return case


def case_spmm_bad_leading_dimension():
    case = Case("spmm_bad_leading_dimension", 2012, build=ALL_OPCODES)
    q = 8
    case.cpl(q, 16)
    case.enable(q)
    matrix = random_matrix(case, FP32, 9, 13, 0.3)
    alpha, beta = spmm_scalars(FP32, 1.0, 0.0)
    good = spmm_desc(case, matrix, 33, 40, 36, alpha, beta, "nan")
    for index, fields in enumerate(({"ldb": 32}, {"ldc": 31})):
        desc = spmm_desc(case, matrix, 33, 40, 36, alpha, beta, "nan")
        desc.set(**fields)
        desc.tag = 0x2A00 + index
        assert descriptor_faults(desc, ALL_OPCODES) == ["leading_dimension"]
        case.post(q, desc)
        case.settle()
        case.wait_records(q)
        case.resume(q)
    good.tag = 0x2A10
    case.post(q, good)
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.total(q)
    statuses = [words[1] >> 16 & 0xF for words, _ in case.records[q]]
    assert statuses == [BAD_DESCRIPTOR, BAD_DESCRIPTOR, OK], statuses
    return case


def case_cpl_ring_65536():
    # the ring lies in memory that the image leaves empty, so only written slots exist
    case = Case("queue_cpl_ring_65536", 2013)
    q = 11
    case.line("cpl %x %x %d" % (q, LARGE_RING, 65536))
    case.queues.program_ring(q, LARGE_RING, 65536)
    case.records.setdefault(q, [])
    case.enable(q)
    for index in range(3):
        case.post(q, small_spmv(case, TYPES[index + 1], 0x2B00 + index))
    case.settle()
    case.wait_records(q)
    case.wait_idle()
    case.apb_read(queue_reg(q, Q_CPL_WRITE), 3, 0xFFFF)
    case.total(q)
    return case


def case_big_spmv_slow_memory():
    # a 3,000-cycle read latency holds about 49 read IDs of a port at once
    case = Case("spmv_big_fp32_slow_memory", 2014)
    return single(case, big_spmv(case, 0x2C00), q=0)


def case_spmv_beta_slow_memory():
    # beta keeps every SpMV read client busy, so the slow memory fills a port's read IDs as far as
    # the reorder slots allow, which is short of all 128
    case = Case("spmv_beta_fp32_slow_memory", 2018)
    matrix = random_matrix(case, FP32, 256, 2048, 0.04)
    alpha, beta = scalars(FP32, 1.0, 0.5)
    return single(case, spmv_desc(case, matrix, alpha=alpha, beta=beta))


def case_reset_data_write_in_flight():
    # B responses take 20,000 cycles, so the reset lands while y's bursts wait for theirs
    case = Case("queue_reset_data_write_in_flight", 2015)
    q, after = 3, 4
    case.cpl(q, 16)
    case.enable(q)
    victim = small_spmv(case, FP32, 0x2D00, m=200, k=24)
    case.post(q, victim)
    case.line("delay 5000")
    case.line("reset 10")
    case.queues.queues[q].pending = []
    case.undefined.append((victim.y, victim.m * out_bytes(victim.dtype)))
    case.apb_read(0x0000, 0x495A0100)
    case.cpl(after, 16)
    case.enable(after)
    case.post(after, small_spmv(case, BF16, 0x2D01))
    case.settle()
    case.wait_records(after)
    case.wait_idle()
    case.total(q)
    case.total(after)
    return case


def case_weight_change_pending():
    # the queue is disabled while its weight changes, so its descriptors stay pending
    case = Case("queue_weight_change_pending", 2016)
    q, other = 2, 12
    case.cpl(q, 16)
    case.cpl(other, 16)
    for index in range(3):
        case.post(q, small_spmv(case, TYPES[index], 0x2E00 + index))
    case.weight(q, 4)
    case.enable(other)
    case.post(other, small_spmv(case, FP32, 0x2E10))
    case.weight(other, 9)
    case.enable(q)
    case.settle()
    case.wait_records(q)
    case.wait_records(other)
    case.wait_idle()
    case.total(q)
    case.total(other)
    return case


def case_write_error_port0():
    # y spans two granules, and the failing beat lies in the one that write port 0 serves
    case = Case("spmv_write_error_port0_fp32", 2017)
    matrix = random_matrix(case, FP32, 160, 12, 0.4)
    desc = spmv_desc(case, matrix)
    beats = range(desc.y & ~(BEAT - 1), desc.y + 160 * 4, BEAT)
    bad = next(beat for beat in beats if not beat >> 8 & 1 and beat >= desc.y)
    case.bad_writes.add(bad)
    case.line("wr_err %x" % bad)
    return single(case, desc)


def cover_cases():
    yield case_global_reset_values
    yield case_abort_halted_resume
    yield case_abort_ring_of_one
    yield case_disable_pending
    yield case_cpl_full_skip
    yield case_sixteen_queues
    yield case_read_decerr
    yield case_record_error
    yield case_irq_masked
    yield case_reset_record_in_flight
    yield case_abort_record_in_flight
    yield case_spmm_bad_leading_dimension
    yield case_cpl_ring_65536
    yield case_big_spmv_slow_memory
    yield case_spmv_beta_slow_memory
    yield case_reset_data_write_in_flight
    yield case_weight_change_pending
    yield case_write_error_port0
