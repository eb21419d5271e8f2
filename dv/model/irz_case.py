import os

import numpy as np

from irz_memory import BEAT, Memory, beats_of
from irz_model import (ABORTED, BAD_COLIDX, BAD_ROWPTR, BOUNDS, DEFAULT_BUILD, OK, READ_ERROR,
                       WRITE_ERROR, CommandQueues, Engine, Outcome, descriptor_faults,
                       output_regions)

QUEUE_BLOCK = 0x1000
QUEUE_STRIDE = 0x100
REG_IRQ_STATUS = 0x010
REG_ERR_STATUS = 0x020
REG_ERR_CLEAR = 0x02C
Q_STATUS = 0x08
Q_DOORBELL = 0x10
Q_SEQ = 0x1C
Q_CPL_WRITE = 0x2C
Q_WORD_MASK = 0x34
Q_WINDOW = 0x80

FULL = 0xFFFFFFFF
MASK32 = 0xFFFFFFFF
UNDEFINED_OUTPUT = (READ_ERROR, WRITE_ERROR, BOUNDS, BAD_ROWPTR, BAD_COLIDX)


def queue_reg(q, offset):
    return QUEUE_BLOCK + QUEUE_STRIDE * q + offset


def align_up(value, align):
    return (value + align - 1) // align * align


class Case:
    # inputs go to both images; commands run on the model image at each wait

    def __init__(self, name, seed, build=DEFAULT_BUILD, start=0x0010_0000):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.init = Memory()
        self.model = Memory()
        self.queues = CommandQueues(self.model, Engine(build))
        self.cursor = start
        self.script = []
        self.records = {}
        self.record_masks = {}
        self.others = {}
        self.totals = {}
        self.checked = set()
        self.undefined = []
        self.regions = []
        self.outputs = {}
        self.bad_reads = set()
        self.bad_writes = set()
        self.notes = []
        self.converged = set()
        self.follows = set()
        self.guarded = []

    # memory placement

    def put(self, addr, data):
        self.init.write(addr, data)
        self.model.write(addr, data)

    def garbage(self, addr, length):
        if length > 0:
            self.put(addr, self.rng.integers(0, 256, length, dtype=np.uint8).tobytes())

    def alloc(self, size, align=BEAT):
        self.cursor = align_up(self.cursor + BEAT * int(self.rng.integers(1, 4)), max(align, BEAT))
        addr = self.cursor
        self.cursor += max(size, 1)
        return addr

    def place(self, data, align=BEAT):
        data = bytes(data)
        addr = self.alloc(len(data), align)
        self.put(addr, data)
        end = addr + len(data)
        self.garbage(end, align_up(end, BEAT) - end)
        return addr

    def output(self, size, initial=None, align=BEAT):
        self.cursor += BEAT
        addr = self.alloc(size, align)
        self.cursor = align_up(self.cursor, BEAT) + BEAT
        first = (addr & ~(BEAT - 1)) - BEAT
        last = align_up(addr + size, BEAT) + BEAT
        self.garbage(first, last - first)
        if initial is not None:
            self.put(addr, initial)
        self.guard(addr, size)
        return addr

    def guard(self, addr, size):
        first = (addr & ~(BEAT - 1)) - BEAT
        last = align_up(addr + size, BEAT) + BEAT
        self.checked.update(range(first, last, BEAT))

    # host script

    def line(self, text):
        self.script.append(text)

    def comment(self, text):
        self.script.append("# " + text)

    def cpl(self, q, size):
        ring = self.output(32 * max(size, 1))
        self.undefined.append((ring, 32 * max(size, 1)))
        self.regions.append((ring, 32 * max(size, 1)))
        self.line("cpl %x %x %d" % (q, ring, size))
        self.queues.program_ring(q, ring, size)
        self.records.setdefault(q, [])
        return ring

    def weight(self, q, weight):
        self.line("weight %x %d" % (q, weight))
        self.queues.queues[q].weight = weight

    def enable(self, q, on=True):
        self.line(("enable %x" if on else "disable %x") % q)
        self.queues.queues[q].enable = on

    def resume(self, q):
        self.line("resume %x" % q)
        self.queues.resume(q)

    def post(self, q, desc):
        words = desc.words()
        if not descriptor_faults(desc, self.queues.engine.build):
            self.regions += output_regions(desc)
        self.line("post %x " % q + " ".join("%08x" % w for w in words))
        return self.queues.commit(q, desc)

    def apb_write(self, addr, data, slverr=0):
        self.line("apb_write %04x %08x %d" % (addr, data, slverr))

    def apb_read(self, addr, data, mask=FULL, slverr=0):
        self.line("apb_read %04x %08x %08x %d" % (addr, data, mask, slverr))

    def wait_records(self, q):
        self.line("wait_records %x %d" % (q, len(self.records.get(q, []))))

    def wait_idle(self):
        self.line("wait_idle")

    # expected results

    def settle(self):
        for done in self.queues.run(self.bad_reads, self.bad_writes):
            self.expect(done)

    @staticmethod
    def record_masks_of(outcome):
        masks = [FULL] * 8
        if outcome.status in UNDEFINED_OUTPUT:
            masks[1] &= ~(3 << 24)
        if outcome.status in (READ_ERROR, WRITE_ERROR, BOUNDS):
            masks[6] &= ~0xC0
            if len(outcome.errors) > 1:
                masks[6] = masks[7] = 0
        return masks

    def expect(self, done, masks=None):
        status = done.outcome.status
        if masks is None:
            masks = self.record_masks_of(done.outcome)
        if status in UNDEFINED_OUTPUT:
            self.undefined += output_regions(done.desc)
        index = len(self.records.setdefault(done.queue, []))
        self.records[done.queue].append((done.words, masks))

        # the second permitted outcome leaves the output regions undefined
        other = done.outcome.other
        if other is not None:
            words = other.record_words(done.seq, done.desc.tag, done.desc.opcode, done.phase)
            self.others[(done.queue, index)] = (words, self.record_masks_of(other),
                                                output_regions(done.desc))

    def kill_running(self, q):
        state = self.queues.queues[q]
        seq, desc = state.pending.pop(0)
        done = self.queues._complete(q, seq, desc, Outcome(status=ABORTED))
        self.undefined += output_regions(desc)
        self.expect(done)

    def abort(self, q, running=False):
        self.line("abort %x" % q)
        if running:
            self.kill_running(q)
        for done in self.queues.abort(q):
            self.expect(done)

    def free_record(self, q, seq, desc):
        words = Outcome().record_words(seq, desc.tag, desc.opcode, 0)
        masks = [FULL, 0x00F0FFFF, 0, 0, 0, 0, 0, 0]
        self.records.setdefault(q, []).append((words, masks))

    def total(self, q):
        self.totals[q] = len(self.records.get(q, []))

    # output files

    def write(self, root):
        path = os.path.join(root, self.name)
        os.makedirs(path, exist_ok=True)
        with open(os.path.join(path, "mem.txt"), "w") as out:
            out.write("# %s seed %d\n" % (self.name, self.seed))
            for addr in sorted(self.init.beats):
                out.write("%x %s\n" % (addr, bytes(reversed(self.init.beats[addr])).hex()))
        with open(os.path.join(path, "script.txt"), "w") as out:
            out.write("\n".join(self.script) + "\n")
        with open(os.path.join(path, "expect.txt"), "w") as out:
            for note in self.notes:
                out.write("# %s\n" % note)
            for q in sorted(self.records):
                for index, (words, masks) in enumerate(self.records[q]):
                    out.write("record %x %d %s %s\n" % (q, index, " ".join("%08x" % w for w in words),
                                                        " ".join("%08x" % m for m in masks)))
                    if (q, index) in self.others:
                        first = words[1] >> 16 & 0xF
                        words, masks, _ = self.others[(q, index)]
                        # either outcome halts the queue or neither does, or a resume right after the
                        # record clears the halt, so later records agree
                        assert index == len(self.records[q]) - 1 or \
                            {first, words[1] >> 16 & 0xF} <= {OK, ABORTED} or \
                            (q, index) in self.converged, \
                            "%s: a record with two outcomes that can halt must be the last of its " \
                            "queue" % self.name
                        out.write("record_other %x %d %s %s\n" % (
                            q, index, " ".join("%08x" % w for w in words),
                            " ".join("%08x" % m for m in masks)))
                    if (q, index) in self.follows:
                        assert (q, index) in self.others and (q, index - 1) in self.others
                        out.write("record_follows %x %d\n" % (q, index))
            for addr, data, mask, record in self.expected_beats():
                suffix = "" if record is None else " %x %d" % record
                out.write("mem %x %s %016x%s\n" % (addr, bytes(reversed(data)).hex(), mask, suffix))
            for addr, data, mask, guard, value, bits in self.guarded:
                out.write("mem_if %x %s %016x %x %s %s\n" % (
                    addr, bytes(reversed(data)).hex(), mask, guard,
                    bytes(reversed(value)).hex(), "%0128x" % bits))
            for q in sorted(self.totals):
                out.write("records_total %x %d\n" % (q, self.totals[q]))
        return path

    def guard_on_record(self, done, ring_base, regions=()):
        """Bytes that must hold their final value when the record of a cut-off command is found
        in memory: the record itself and the command's output regions."""
        addr = ring_base + 32 * done.slot
        beat = addr & ~(BEAT - 1)
        shift = 8 * (addr - beat)
        value = bytearray(BEAT)
        value[addr - beat:addr - beat + 32] = b"".join(w.to_bytes(4, "little") for w in done.words)
        # sequence number, tag and phase name the record
        bits = (MASK32 | 0x8000FFFF << 32) << shift
        self.guarded.append((beat, bytes(value), ((1 << 32) - 1) << (addr - beat), beat,
                             bytes(value), bits))
        for out_beat, mask in self.region_masks(regions).items():
            self.guarded.append((out_beat, self.model.read(out_beat, BEAT), mask, beat,
                                 bytes(value), bits))

    def check_guards(self):
        for beat in self.checked:
            before, after = self.init.read(beat, BEAT), self.model.read(beat, BEAT)
            for offset in range(BEAT):
                if before[offset] != after[offset]:
                    addr = beat + offset
                    assert any(base <= addr < base + size for base, size in self.regions), \
                        "%s: model wrote %x outside its regions" % (self.name, addr)

    def region_masks(self, regions):
        masks = {}
        for base, size in regions:
            for beat in beats_of(base, size):
                if beat in self.checked:
                    lo = max(base, beat) - beat
                    hi = min(base + size, beat + BEAT) - beat
                    masks[beat] = masks.get(beat, 0) | (((1 << (hi - lo)) - 1) << lo)
        return masks

    def expected_beats(self):
        """(beat, data, mask, record): record names the (queue, index) whose first outcome the
        bytes depend on, or None."""
        self.check_guards()
        free = self.region_masks(self.undefined)
        conditional = {}
        for record, (_, _, regions) in self.others.items():
            for beat, mask in self.region_masks(regions).items():
                conditional[beat] = (record, mask)
        for beat in sorted(self.checked):
            mask = ((1 << BEAT) - 1) & ~free.get(beat, 0)
            record, optional = conditional.get(beat, (None, 0))
            data = self.model.read(beat, BEAT)
            if mask & ~optional:
                yield beat, data, mask & ~optional, None
            if mask & optional:
                yield beat, data, mask & optional, record
