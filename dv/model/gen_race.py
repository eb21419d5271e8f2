"""Random top-level streams with aborts and resets timed by events at the ports: aborts that race a
command ending in OVERFLOW, an error response or a failed check, aborts of a queue whose command is
finishing, and resets with commands running on several queues and records in flight."""

import numpy as np

from gen_stream import GRANULE, KINDS, QUEUES, TYPES
from gen_stress import Stress, StressProfile, seed_main
from irz_case import Q_SEQ, Q_STATUS, REG_ERR_STATUS, REG_IRQ_STATUS, align_up, queue_reg
from irz_memory import BEAT
from irz_model import (ABORTED, ALL_OPCODES, BAD_COLIDX, BAD_DESCRIPTOR, BAD_ROWPTR, CONVERT,
                       FLAG_TO_CSR, OK, OVERFLOW, READ_ERROR, SYMBOLIC, WRITE_ERROR, Outcome,
                       QueueState, ceil4, descriptor_faults, output_regions)
from irz_numeric import TYPE_NAMES

CAUSES = ("overflow", "read_error", "write_error", "bad_descriptor", "bad_meta")
CAUSE_STATUS = {"overflow": (OVERFLOW,), "read_error": (READ_ERROR,),
                "write_error": (WRITE_ERROR,), "bad_descriptor": (BAD_DESCRIPTOR,)}
CAPPED = ("spgemm", "to_bcsr", "to_csr")
INDEXED = ("spmv", "spmm", "spgemm", "symbolic", "to_bcsr", "to_csr")
OPCODE_KINDS = {1: "spmv", 2: "spmm", 3: "spgemm", 4: "symbolic", 6: "dot", 7: "axpy"}


class RaceProfile(StressProfile):
    def __init__(self, commands, halting=0.3, finish=0.15, inflight=2, causes=CAUSES,
                 **kwargs):
        kwargs.setdefault("race", 0.05)
        kwargs.setdefault("may", 0.05)
        kwargs.setdefault("resets", 0)
        super().__init__(commands, **kwargs)
        self.halting = halting
        self.finish = finish
        self.inflight = inflight
        self.causes = causes


class Race(Stress):
    def __init__(self, name, seed, profile):
        super().__init__(name, seed, profile)
        self.events = 0
        self.error_kinds = set()
        self.race_tally = {}

    def note(self, label):
        self.race_tally[label] = self.race_tally.get(label, 0) + 1

    def arm(self, kind, key=None):
        self.events += 1
        name = "e%d" % self.events
        self.case.line("arm %s %s" % (name, kind) + ("" if key is None else " %x" % key))
        return name

    def labelled(self, kind, dtype):
        d, reads, writes = self.command(kind, dtype)
        return kind, dtype, d, reads, writes, kind + ("_" + self.variant if self.variant else "")

    def drop(self, item):
        self.counts[item[0]] -= 1
        self.tally[item[5]] -= 1

    def ok_command(self, kinds=KINDS, tries=4):
        # a command of the stream whose own outcome is OK, or None
        for _ in range(tries):
            kind = kinds[int(self.rng.integers(0, len(kinds)))]
            item = self.labelled(kind, TYPES[int(self.rng.integers(0, len(TYPES)))])
            if self.dry_status(item[2]) == OK:
                return item
            self.drop(item)
        return None

    def short_command(self):
        # a DOT of a few elements, so a record follows its dispatch closely
        dtype = TYPES[int(self.rng.integers(0, len(TYPES)))]
        vector = self.profile.vector
        self.profile.vector = int(self.rng.integers(1, 40))
        item = self.labelled("dot", dtype)
        self.profile.vector = vector
        return item

    def inject(self, d, reads, writes):
        faulty = super().inject(d, reads, writes)
        if faulty and d.opcode and self.dry_status(d, self.case.bad_reads) == READ_ERROR:
            self.error_kinds.add(self.kind_of(d))
        return faulty

    @staticmethod
    def kind_of(d):
        if d.opcode == CONVERT:
            return "to_csr" if d.flags & FLAG_TO_CSR else "to_bcsr"
        return OPCODE_KINDS[d.opcode]

    # the victim of a halting race

    def halting_victim(self, cause, kind, dtype):
        """(kind, descriptor, script lines before the posts, event kind, key, delays) of a command
        that ends with the cause's status, or None."""
        rng = self.rng
        case = self.case
        if cause == "overflow" and kind not in CAPPED:
            kind = CAPPED[int(rng.integers(0, len(CAPPED)))]
        if cause == "bad_meta" and kind not in INDEXED:
            kind = INDEXED[int(rng.integers(0, len(INDEXED)))]
        d, reads, writes = self.command(kind, dtype)
        lines = []
        bad_reads, bad_writes = set(), set()
        if cause == "overflow":
            count = self.probe_count(d)
            if count == 0:
                self.discard(kind)
                return None
            # the output regions were sized for the drawn cap, so the new cap stays within it
            d.cap = int(rng.integers(0, min(count, d.cap + 1)))
            beat = max(writes)
            event, key, delays = "wr", beat, (0, 250)
        elif cause == "read_error":
            beat = sorted(reads)[int(rng.integers(0, len(reads)))]
            if self.dry_status(d, {beat}) != READ_ERROR:
                self.discard(kind)
                return None
            bad_reads.add(beat)
            lines.append("%s %x" % ("rd_decerr" if rng.random() < 0.25 else "rd_err", beat))
            event, key, delays = "rd", beat, (0, 120)
        elif cause == "write_error":
            beat = sorted(writes)[int(rng.integers(0, len(writes)))]
            if self.dry_status(d, (), {beat}) != WRITE_ERROR:
                self.discard(kind)
                return None
            bad_writes.add(beat)
            lines.append("wr_err %x" % beat)
            event, key, delays = "wr", beat, (0, 200)
        elif cause == "bad_descriptor":
            self.spoil(d, kind)
            event, key, delays = None, None, (0, 60)
        else:
            beat = self.spoil_metadata(d, kind)
            if beat is None:
                self.discard(kind)
                return None
            event, key, delays = "rd", beat, (0, 120)
        status = self.dry_status(d, bad_reads, bad_writes)
        if status not in CAUSE_STATUS.get(cause, (BAD_ROWPTR, BAD_COLIDX)):
            self.discard(kind)
            return None
        case.bad_reads |= bad_reads
        case.bad_writes |= bad_writes
        return kind, d, lines, event, key, delays

    def spoil(self, d, kind):
        rng = self.rng
        choice = int(rng.integers(0, 4))
        if choice == 0:
            d.opcode = int(rng.choice([0, 8, 9, 15, 255]))
        elif choice == 1 and d.opcode != SYMBOLIC:
            d.dtype = int(rng.integers(4, 16))
        elif choice == 2:
            d.m = int(rng.choice([0, (1 << 31) + 1]))
        else:
            name = {"spmv": "y", "axpy": "y", "dot": "result", "spmm": "dense_c",
                    "symbolic": "p"}.get(kind, "c_rowptr")
            setattr(d, name, getattr(d, name) + int(rng.choice([1, 4, 8])) % 8 + 1)
        assert descriptor_faults(d, ALL_OPCODES), (kind, d.opcode)

    def spoil_metadata(self, d, kind):
        # one column index out of range or one row pointer entry past the count, in memory
        rng = self.rng
        case = self.case
        if not d.a_nnz:
            return None
        if rng.random() < 0.6:
            p = int(rng.integers(0, d.a_nnz))
            limit = d.k if kind == "to_bcsr" else ceil4(d.k)
            value = int(rng.integers(limit, 1 << 32))
            addr = d.a_colidx + 4 * p
            case.put(addr, value.to_bytes(4, "little"))
        else:
            rows = d.m if kind == "to_bcsr" else ceil4(d.m)
            addr = d.a_rowptr + 8 * rows
            case.put(addr, (d.a_nnz + int(rng.integers(1, 5))).to_bytes(8, "little"))
        return addr & ~(BEAT - 1)

    def race_halting(self, kind, dtype, index, cause):
        rng = self.rng
        case = self.case
        q = self.quiet_queue()
        if q is None:
            return False
        ahead = None
        # no command ahead on a ring of two records, because its record is read only after the
        # abort and would hold the one free slot, so the victim would wait instead of racing
        wants_ahead = rng.random() < 0.35 or cause == "bad_descriptor" and rng.random() < 0.7
        if wants_ahead and self.ring[q] > 2:
            ahead = self.short_command() if rng.random() < 0.5 else self.ok_command()
        victim = self.halting_victim(cause, kind, dtype)
        if victim is None:
            if ahead is not None:
                self.drop(ahead)
            return False
        kind, d, lines, event, key, delays = victim
        behind = []
        while len(behind) < 2 and rng.random() < 0.5:
            other = self.ok_command()
            if other is None:
                break
            behind.append(other)

        delay = int(rng.integers(*delays))
        if event is None and ahead is not None:
            event, key, delay = "rec", q, int(rng.integers(0, 40))
        case.comment("command %d: %s%s %s on queue %x ending in %s, aborted %d cycles after %s" % (
            index, "a command, then " if ahead else "", kind, TYPE_NAMES[dtype & 3], q, cause,
            delay, "the doorbell" if event is None else "event " + event))
        self.side_traffic({q}, int(rng.integers(0, 3)))
        for line in lines:
            case.line(line)
        name = self.arm(event, key) if event else None
        posts = ([ahead[2]] if ahead else []) + [d] + [item[2] for item in behind]
        for desc in posts:
            case.post(q, desc)
        if name:
            case.line("wait_event %s %d" % (name, delay))
        else:
            case.line("delay %d" % delay)

        # a command ahead has issued its record before its successor starts, so it keeps OK; the
        # victim ends with its own status or ABORTED, and behind it the queue is either halted or
        # aborting, so every later descriptor is ABORTED
        state = case.queues.queues[q]
        engine = case.queues.engine
        if ahead:
            seq, desc = state.pending.pop(0)
            outcome = engine.run(desc, case.queues.mem, case.bad_reads, case.bad_writes)
            assert outcome.status == OK and outcome.other is None, outcome
            case.expect(case.queues._complete(q, seq, desc, outcome))
        seq, desc = state.pending.pop(0)
        outcome = engine.run(desc, case.queues.mem, case.bad_reads, case.bad_writes)
        assert outcome.other is None, (cause, outcome)
        record = len(case.records[q])
        if cause == "bad_descriptor":
            # neither outcome writes anything, and a spoiled field can describe no region at all
            done = case.queues._complete(q, seq, desc, outcome)
            case.expect(done)
            other = Outcome(status=ABORTED)
            case.others[(q, record)] = (
                other.record_words(done.seq, desc.tag, desc.opcode, done.phase),
                case.record_masks_of(other), [])
        else:
            outcome.other = Outcome(status=ABORTED)
            case.expect(case.queues._complete(q, seq, desc, outcome))
        self.converged.add((q, record))
        while state.pending:
            seq, desc = state.pending.pop(0)
            case.expect(case.queues._complete(q, seq, desc, Outcome(status=ABORTED)))
        case.abort(q)
        self.wait(q)
        if outcome.status != OVERFLOW:
            self.uncertain_error = True
        self.note(cause)
        case.notes.append("race %x %d %s %s delay %d" % (q, record, cause, kind, delay))
        return True

    # an abort of a queue whose command is finishing

    def race_finish(self, index):
        rng = self.rng
        case = self.case
        q = self.quiet_queue()
        if q is None:
            return False
        first = self.ok_command()
        if first is None:
            return False
        chain = [first]
        for _ in range(int(rng.integers(1, 3))):
            item = self.short_command() if rng.random() < 0.5 else self.ok_command()
            if item is None or self.dry_status(item[2]) != OK:
                if item is not None:
                    self.drop(item)
                break
            chain.append(item)
        at_record = len(chain) > 1 and rng.random() < 0.5
        self.side_traffic({q}, int(rng.integers(0, 3)))
        if at_record:
            name = self.arm("rec", q)
            delay = int(rng.integers(0, 40))
        else:
            name = self.arm("wr", max(first[4]))
            delay = int(rng.integers(0, 250))
        case.comment("command %d: %s on queue %x, aborted %d cycles after %s" % (
            index, ", ".join("%s %s" % (item[0], TYPE_NAMES[item[1]]) for item in chain), q, delay,
            "its first record AW" if at_record else "the last output beat of the first"))
        for item in chain:
            case.post(q, item[2])
        case.line("wait_event %s %d" % (name, delay))

        # once the testbench has seen the record AW of the first command, the abort finds it
        # issued and it keeps OK; the others are OK or ABORTED, and ABORTED behind ABORTED
        state = case.queues.queues[q]
        engine = case.queues.engine
        start = len(case.records[q])
        for position in range(len(chain)):
            seq, desc = state.pending.pop(0)
            outcome = engine.run(desc, case.queues.mem, case.bad_reads, case.bad_writes)
            assert outcome.status == OK and outcome.other is None, outcome
            if not (at_record and position == 0):
                outcome.other = Outcome(status=ABORTED)
            case.expect(case.queues._complete(q, seq, desc, outcome))
        for record in range(start + 1 + int(at_record), len(case.records[q])):
            case.follows.add((q, record))
        case.abort(q)
        self.wait(q)
        self.note("finish_record" if at_record else "finish_write")
        case.notes.append("race %x %d %s %s delay %d" % (
            q, start + int(at_record), "finish_record" if at_record else "finish_write", chain[0][0],
            delay))
        return True

    # a reset with commands running on several queues and a record in flight

    def reset_inflight(self, index):
        rng = self.rng
        case = self.case
        self.sync_all()
        queues = sorted(self.enabled - self.paused)
        chosen = [queues[int(i)] for i in rng.choice(len(queues), min(len(queues), int(
            rng.integers(3, 6))), replace=False)]
        case.comment("before command %d: reset with commands on queues %s and a record in flight"
                     % (index, " ".join("%x" % q for q in chosen)))

        # a queue left halted by an earlier race would hold its commands back until the reset
        for q in chosen:
            if case.queues.queues[q].halted:
                case.resume(q)
        posted = []
        for position, q in enumerate(chosen):
            count = int(rng.integers(1, 3))
            for number in range(count):
                if position == 0 and number == 0:
                    item = self.short_command()
                else:
                    item = self.ok_command()
                if item is None:
                    continue
                self.drop(item)
                posted.append((q, item[2]))

        # a disabled queue whose descriptors are aborted just before the reset
        parked = [q for q in sorted(self.parked) if q not in chosen]
        aborted = None
        if parked and rng.random() < 0.6:
            aborted = parked[int(rng.integers(0, len(parked)))]
            for _ in range(int(rng.integers(1, 4))):
                item = self.ok_command()
                if item is None:
                    break
                self.drop(item)
                posted.append((aborted, item[2]))

        name = self.arm("rec", chosen[0])
        for q, desc in posted:
            self.post_doomed(q, desc)
        delay = int(rng.integers(0, 100))
        case.line("wait_event %s %d 20000" % (name, delay))
        if aborted is not None:
            case.line("abort %x" % aborted)
        case.line("reset %d" % int(rng.integers(1, 20)))

        # the model runs the cut-off commands to learn their records and outputs; a record found
        # in the old ring after the reset must be exact, and so must the outputs of its command,
        # because the record is written only after every data write has its B response
        bases = {q: case.queues.queues[q].ring_base for q in range(QUEUES)}
        done = case.queues.run(case.bad_reads, case.bad_writes)
        if aborted is not None:
            done += case.queues.abort(aborted)
        for item in done:
            if item.outcome.status in (OK, OVERFLOW):
                case.undefined += output_regions(item.desc)
                case.guard_on_record(item, bases[item.queue], output_regions(item.desc))
            else:
                case.guard_on_record(item, bases[item.queue])
        for state in case.queues.queues:
            for _, desc in state.pending:
                case.undefined += output_regions(desc)
        self.after_reset(chosen)
        self.note("reset_inflight")

    def after_reset(self, chosen):
        # the same set-up as after the stress streams' resets
        rng = self.rng
        case = self.case
        case.queues.queues = [QueueState() for _ in case.queues.queues]
        case.queues.pointer = QUEUES - 1
        case.queues.served = None
        wait = int(rng.integers(0, 7))
        if wait:
            case.line("delay %d" % wait)
        for q in chosen[:2]:
            case.apb_read(queue_reg(q, Q_STATUS), 0)
            case.apb_read(queue_reg(q, Q_SEQ), 0)
        case.apb_read(REG_ERR_STATUS, 0)
        case.apb_read(REG_IRQ_STATUS, 0)
        self.uncertain_error = False
        self.paused = set()
        self.enabled = set()
        case.cursor = align_up(case.cursor, GRANULE) + GRANULE
        case.line("irqen %x" % int(rng.integers(0, 1 << 17)))
        for q in range(QUEUES):
            self.waited[q] = len(case.records.get(q, []))
            self.base[q] = self.waited[q]
            case.cpl(q, self.ring[q])
            if rng.random() < 0.5:
                case.weight(q, int(rng.integers(1, 16)))
            else:
                case.queues.queues[q].weight = 1
        case.cursor = align_up(case.cursor, GRANULE) + GRANULE
        for q in rng.permutation(QUEUES):
            if int(q) not in self.parked:
                case.enable(int(q))
                self.enabled.add(int(q))
        self.resets += 1

    # every command kind ends after a read error, with no abort to help it

    def read_error_alone(self, kind):
        rng = self.rng
        case = self.case
        q = self.quiet_queue()
        if q is None:
            return False
        dtype = TYPES[int(rng.integers(0, len(TYPES)))]
        d, reads, _ = self.command(kind, dtype)
        beat = sorted(reads)[int(rng.integers(0, len(reads)))]
        if self.dry_status(d, {beat}) != READ_ERROR:
            self.discard(kind)
            return False
        case.bad_reads.add(beat)
        case.line("%s %x" % ("rd_decerr" if rng.random() < 0.25 else "rd_err", beat))
        case.comment("%s %s on queue %x, read error on beat %x and no abort" % (
            kind, TYPE_NAMES[dtype], q, beat))
        case.post(q, d)
        case.settle()
        self.wait(q)
        case.resume(q)
        self.error_kinds.add(kind)
        self.note("read_error_alone")
        return True

    # stream

    def run(self):
        case = self.case
        rng = self.rng
        profile = self.profile
        self.races = self.mays = self.resets = self.behind = 0
        self.setup()

        combos = [(kind, dtype) for kind in KINDS for dtype in TYPES]
        order = [combos[i] for i in rng.permutation(len(combos))]
        while len(order) < profile.commands:
            order.append(combos[int(rng.integers(0, len(combos)))])
        order = order[:profile.commands]
        resets = set(int(i) for i in rng.choice(range(4, profile.commands - 2), profile.inflight,
                                                replace=False)) if profile.inflight else set()
        causes = list(profile.causes)
        turn = int(rng.integers(0, len(causes)))

        for index, (kind, dtype) in enumerate(order):
            if index in resets:
                self.reset_inflight(index)
            if rng.random() < profile.stall:
                case.line("stall %d %d" % (rng.choice([0, 5, 10, 30, 50, 75]),
                                           rng.choice([0, 5, 10, 30, 50, 75])))
            if rng.random() < 0.1:
                q = int(rng.integers(0, QUEUES))
                case.weight(q, int(rng.integers(1, 16)))
            if rng.random() < profile.pause:
                self.toggle()
            roll = rng.random()
            if roll < profile.halting:
                cause = causes[turn % len(causes)]
                turn += 1
                if self.race_halting(kind, dtype, index, cause):
                    continue
            roll -= profile.halting
            if 0 <= roll < profile.finish and self.race_finish(index):
                continue
            roll -= profile.finish
            if 0 <= roll < profile.race and self.race_abort(kind, dtype, index):
                continue
            roll -= profile.race
            if 0 <= roll < profile.may and self.may_read_error(kind, dtype, index):
                continue
            q = self.pick_queue()
            if self.outstanding(q) >= self.limit[q]:
                self.drain(q)
            d, reads, writes = self.command(kind, dtype)
            faulty = self.inject(d, reads, writes)
            case.comment("command %d: %s%s %s on queue %x" % (
                index, kind, " (%s)" % self.variant if self.variant else "", TYPE_NAMES[dtype], q))
            case.post(q, d)
            if faulty and kind == "spgemm" and q not in self.parked:
                self.abort_parked()
            elif rng.random() < profile.park_abort:
                self.abort_parked()
            if rng.random() < profile.sync:
                case.settle()
                for other in range(QUEUES):
                    self.wait(other)

        for kind in KINDS:
            for _ in range(4):
                if kind in self.error_kinds or self.read_error_alone(kind):
                    break

        for q in sorted(self.parked):
            self.drain(q, keep_parked=False)
        for q in range(QUEUES):
            self.drain(q)
        case.settle()
        for q in range(QUEUES):
            self.wait(q)
        case.wait_idle()
        self.final_checks()
        case.notes.append("timed races " + " ".join(
            "%s=%d" % item for item in sorted(self.race_tally.items())))
        case.notes.append("must-read errors without an abort on " + " ".join(sorted(self.error_kinds)))
        return case


FAST_MEMORY = "+rd_latency=0 +rd_jitter=0 +wr_latency=0 +wr_jitter=0"
NO_INTERLEAVE = "+rd_interleave=0 +rd_jitter=400"
SLOW_WRITE = "+wr_latency=400 +wr_jitter=300"
SLOW_READ = "+rd_latency=1000 +rd_jitter=500"
STALLS = "+rd_stall=30 +wr_stall=30"
JITTER = "+rd_latency=50 +rd_jitter=600 +wr_jitter=200"

RACES = (
    # name, seed, profile, memory timing
    ("amber", 8201, RaceProfile(16, size=24), ""),
    ("basalt", 8202, RaceProfile(16, size=24, halting=0.5), FAST_MEMORY),
    ("cobalt", 8203, RaceProfile(28), STALLS),
    ("dolomite", 8204, RaceProfile(28, causes=("overflow",), short_cap=0.4), JITTER),
    ("flint", 8205, RaceProfile(28, causes=("read_error", "write_error")), NO_INTERLEAVE),
    ("garnet", 8206, RaceProfile(28, causes=("bad_descriptor", "bad_meta")), ""),
    ("jasper", 8207, RaceProfile(28, finish=0.4, halting=0.15), SLOW_WRITE),
    ("marble", 8208, RaceProfile(28, inflight=3), STALLS),
    ("onyx", 8209, RaceProfile(28, inflight=3, halting=0.4), SLOW_READ),
    ("quartz", 8210, RaceProfile(32, halting=0.35, finish=0.2, race=0.1), JITTER),
    ("slate", 8211, RaceProfile(32, read_errors=0.2, causes=("read_error",)), FAST_MEMORY),
    ("topaz", 8212, RaceProfile(32, finish=0.3, inflight=2, park=0.2), NO_INTERLEAVE),
)

PLUSARGS = {"race_" + name: (timing + " +action_limit=2000000").strip()
            for name, _, _, timing in RACES}


def case_race(name, seed, profile):
    return Race("race_" + name, seed, profile).run()


def race_cases():
    for name, seed, profile, _ in RACES:
        yield lambda name=name, seed=seed, profile=profile: case_race(name, seed, profile)


def draw_race(draw):
    return RaceProfile(int(draw.integers(16, 33)), size=int(draw.choice([24, 40])),
                       halting=float(draw.uniform(0.2, 0.5)),
                       finish=float(draw.uniform(0.05, 0.3)),
                       inflight=int(draw.integers(1, 4)))


def main():
    seed_main("write extra race cases at given seeds", "race", RACES, draw_race, Race)


if __name__ == "__main__":
    main()
