"""Random top-level stress: mixed command streams over many queues, with aborts of running
commands, errors on beats that may be read, and resets in mid-traffic."""

import numpy as np

from gen_stream import GRANULE, KINDS, QUEUES, TYPES, Profile, Stream, raw_bytes, scalar_is_zero
from irz_case import (Q_CPL_WRITE, Q_SEQ, Q_STATUS, REG_ERR_CLEAR, REG_ERR_STATUS,
                      REG_IRQ_STATUS, align_up, queue_reg)
from irz_matrix import to_bcsr, to_bits, to_csr
from irz_memory import BEAT, beats_of
from irz_model import (ABORTED, ALL_OPCODES, CONVERT, FLAG_TO_CSR, OK, OVERFLOW, READ_ERROR,
                       SPGEMM, SYMBOLIC, Descriptor, Engine, Outcome, QueueState, ceil4,
                       descriptor_faults, may_read, operand_arrays, output_regions)
from irz_numeric import FP64, INT8, TYPE_NAMES, in_bytes, in_numpy, out_bytes

ERROR_STATUSES = (1, 2, 3, 4, 5, 6)
FAR_BASE = 0x0000_4000_0000_0000
FAR_STEP = 1 << 36
TOP = 1 << 31


class StressProfile(Profile):
    def __init__(self, commands, race=0.1, may=0.07, high=0.1, cancel=0.3, empty=0.35,
                 short_cap=0.25, resets=1, behind=0.5, **kwargs):
        super().__init__(commands, **kwargs)
        self.behind = behind
        self.race = race
        self.may = may
        self.high = high
        self.cancel = cancel
        self.empty = empty
        self.short_cap = short_cap
        self.resets = resets


class Stress(Stream):
    def __init__(self, name, seed, profile):
        super().__init__(name, seed, profile)
        self.far = FAR_BASE
        self.base = [0] * QUEUES
        self.doomed = 0
        self.uncertain_error = False
        self.converged = self.case.converged
        self.tally = {}

    # shapes

    def dim(self, limit=None):
        # three in four dimensions are not a multiple of 4
        limit = limit or self.profile.size
        value = int(self.rng.integers(1, limit + 1))
        if value % 4 == 0 and limit > 4 and self.rng.random() < 0.75:
            value = value - 1 if value > 1 else value + 1
        return value

    def thin(self, rows, cols, raw, m):
        # whole block rows left empty
        if len(rows) == 0 or self.rng.random() >= self.profile.empty:
            return rows, cols, raw
        mb = ceil4(m)
        empty = set(int(r) for r in self.rng.choice(mb, max(1, mb // 3), replace=False))
        keep = np.array([int(r) // 4 not in empty for r in rows], dtype=bool)
        return np.asarray(rows)[keep], np.asarray(cols)[keep], np.asarray(raw)[keep]

    def pattern(self, dtype, m, k):
        rows, cols, raw = super().pattern(dtype, m, k)
        return self.thin(rows, cols, raw, m)

    def pick_cap(self, count):
        if count and self.rng.random() < self.profile.short_cap:
            return count - int(self.rng.integers(1, count + 1))
        return count + int(self.rng.integers(0, 4))

    def far_alloc(self, size):
        addr = self.far
        self.far += max(FAR_STEP, align_up(size, FAR_STEP))
        return addr

    # high indices

    def spmv_from(self, dtype, a, x):
        m, k = a.m, a.k
        e, o = in_bytes(dtype), out_bytes(dtype)
        rowptr, colidx, values = self.place_bcsr(a)
        alpha, beta = self.scalars(dtype)
        read_y = not scalar_is_zero(dtype, beta)
        y = self.output(m * o, BEAT, self.old_output(dtype, m, read_y))
        d = Descriptor(opcode=1, dtype=dtype, m=m, k=k, a_rowptr=rowptr, a_colidx=colidx,
                       a_values=values, a_nnz=a.nnzb).set(x=x, y=y, alpha=alpha, beta=beta)
        reads = self.meta_beats(rowptr, colidx, a)
        reads |= self.block_beats(values, e, a.rowptr, a.colidx, m, k)
        for block in set(int(c) for c in a.colidx):
            reads.update(beats_of(x + 4 * block * e, min(4, k - 4 * block) * e))
        if read_y:
            reads.update(beats_of(y, m * o))
        return d, reads, set(beats_of(y, m * o))

    def top_columns(self, limit, count):
        # element columns near the top of the range, and a few low ones
        blocks = ceil4(limit)
        picks = sorted({0, 1, blocks - 1, blocks - 2, blocks - 3, blocks - 6, blocks - 300,
                        blocks - 301, 1 << 20})
        cols = []
        for block in self.rng.choice(picks, min(count, len(picks)), replace=False):
            for kk in range(4):
                col = 4 * int(block) + kk
                if col < limit and self.rng.random() < 0.7:
                    cols.append(col)
        return sorted(set(cols)) or [limit - 1]

    def high_elements(self, dtype, m, limit, per_row):
        rows, cols = [], []
        for i in range(m):
            if self.rng.random() < 0.2:
                continue
            for col in self.top_columns(limit, per_row):
                rows.append(i)
                cols.append(col)
        return (np.array(rows, dtype=np.int64), np.array(cols, dtype=np.int64),
                self.values(dtype, len(rows)))

    def make_spmv_high(self, dtype):
        m = self.dim(24)
        k = TOP - int(self.rng.integers(0, 8))
        rows, cols, raw = self.high_elements(dtype, m, k, 3)
        a = to_bcsr(rows, cols, raw, m, k, dtype, rng=self.rng)
        e = in_bytes(dtype)
        x = self.far_alloc(e * k)
        for block in sorted(set(int(b) for b in a.colidx)):
            for beat in beats_of(x + 4 * block * e, 4 * e):
                self.case.garbage(beat, BEAT)
            count = min(4, k - 4 * block)
            self.case.put(x + 4 * block * e, raw_bytes(in_numpy(dtype),
                                                       self.values(dtype, count)))
        return self.spmv_from(dtype, a, x)

    def make_gemm_high(self, dtype, with_values):
        m, k = self.dim(), self.dim()
        n = TOP - int(self.rng.integers(0, 8))
        a = self.bcsr(dtype, m, k)
        rows, cols, raw = self.high_elements(dtype, k, n, 3)
        b = to_bcsr(rows, cols, raw, k, n, dtype, rng=self.rng)
        return self.gemm_from(dtype, a, b, with_values)

    def make_convert_high(self, dtype, to_csr_direction):
        m = self.dim(24)
        k = TOP - int(self.rng.integers(0, 8))
        rows, cols, raw = self.high_elements(dtype, m, k, 2)
        e = in_bytes(dtype)
        if to_csr_direction:
            a = to_bcsr(rows, cols, raw, m, k, dtype, rng=self.rng)
            rowptr, colidx, values = self.place_bcsr(a)
            d = Descriptor(opcode=CONVERT, dtype=dtype, flags=FLAG_TO_CSR, m=m, k=k,
                           a_rowptr=rowptr, a_colidx=colidx, a_values=values, a_nnz=a.nnzb)
            d.cap = self.pick_cap(self.probe_count(d))
            d.c_rowptr = self.output(8 * (m + 1), 8)
            d.c_colidx = self.output(4 * d.cap, 4)
            d.c_values = self.output(e * d.cap, e)
            reads = self.meta_beats(rowptr, colidx, a)
            reads |= self.block_beats(values, e, a.rowptr, a.colidx, m, k)
            return d, reads, set(beats_of(d.c_rowptr, 8 * (m + 1)))
        csr = to_csr(rows, cols, raw, m, k, dtype)
        d = Descriptor(opcode=CONVERT, dtype=dtype, m=m, k=k, a_nnz=csr.nnz)
        d.a_rowptr = self.place(raw_bytes(np.uint64, csr.rowptr), 8)
        d.a_colidx = self.place(raw_bytes(np.uint32, csr.colidx), 4)
        d.a_values = self.place(raw_bytes(in_numpy(dtype), csr.values), e)
        blocks = len(set((int(r) // 4, int(c) // 4) for r, c in zip(rows, cols)))
        d.cap = self.pick_cap(blocks)
        mb = ceil4(m)
        d.c_rowptr = self.output(8 * (mb + 1), 8)
        d.c_colidx = self.output(4 * d.cap, 4)
        d.c_values = self.output(16 * e * d.cap)
        reads = set(beats_of(d.a_rowptr, 8 * (m + 1)))
        reads.update(beats_of(d.a_colidx, 4 * csr.nnz))
        reads.update(beats_of(d.a_values, e * csr.nnz))
        return d, reads, set(beats_of(d.c_rowptr, 8 * (mb + 1)))

    # spgemm operands

    def gemm_from(self, dtype, a, b, with_values):
        m, k, n = a.m, a.k, b.k
        a_ptr, a_idx, a_val = self.place_bcsr(a, with_values)
        b_ptr, b_idx, b_val = self.place_bcsr(b, with_values)
        d = Descriptor(dtype=dtype, m=m, k=k, n=n, a_rowptr=a_ptr, a_colidx=a_idx, a_values=a_val,
                       a_nnz=a.nnzb, b_rowptr=b_ptr, b_colidx=b_idx, b_values=b_val, b_nnz=b.nnzb)
        e = in_bytes(dtype)
        used = set(int(c) for c in a.colidx)
        reads = self.meta_beats(a_ptr, a_idx, a)
        for kblock in used:
            start, end = int(b.rowptr[kblock]), int(b.rowptr[kblock + 1])
            reads.update(beats_of(b_ptr + 8 * kblock, 16))
            reads.update(beats_of(b_idx + 4 * start, 4 * (end - start)))
        if with_values:
            full = {kb for kb in used if b.rowptr[kb + 1] > b.rowptr[kb]}
            reads |= self.block_beats(a_val, e, a.rowptr, a.colidx, m, k,
                                      lambda p: int(a.colidx[p]) in full)
            reads |= self.block_beats(b_val, e, b.rowptr, b.colidx, k, n,
                                      lambda p: self.row_of(b, p) in used)
        return d, reads

    def small_ints(self, count):
        values = np.round(self.rng.standard_normal(count) * 3)
        values[values == 0] = 1
        return values

    def cancel_operands(self, dtype):
        # B row k2 is the negated copy of row k1 on columns that no other B row holds, and half
        # of the A rows hold equal blocks at k1 and k2, so those C blocks sum to exactly zero
        rng = self.rng
        m, n = self.dim(), self.dim()
        k = int(rng.integers(9, self.profile.size + 1))
        kb = ceil4(k)
        k1, k2 = sorted(int(v) for v in rng.choice(kb - 1, 2, replace=False))
        b_rows, b_cols, _ = self.pattern(dtype, k, n)
        first = [(r, c) for r, c in zip(b_rows, b_cols) if r // 4 == k1]
        if not first:
            first = [(4 * k1 + int(rng.integers(0, 4)), int(c))
                     for c in rng.choice(n, min(n, 3), replace=False)]
        held = set(c // 4 for _, c in first)
        b_elems = {}
        for r, c in zip(b_rows, b_cols):
            if int(c) // 4 not in held and int(r) // 4 != k2:
                b_elems[(int(r), int(c))] = None
        first_values = self.small_ints(len(first))
        for (r, c), value in zip(first, first_values):
            b_elems[(int(r), int(c))] = value
            b_elems[(int(r) - 4 * k1 + 4 * k2, int(c))] = -value
        rest = [key for key, value in b_elems.items() if value is None]
        for key, value in zip(rest, self.small_ints(len(rest))):
            b_elems[key] = value
        keys = sorted(b_elems)
        b = to_bcsr([r for r, _ in keys], [c for _, c in keys],
                    to_bits(dtype, np.array([b_elems[key] for key in keys])), k, n, dtype,
                    rng=rng)

        a_rows, a_cols, _ = self.pattern(dtype, m, k)
        a_elems = {}
        pairs = set()
        for block_row in range(ceil4(m)):
            if rng.random() < 0.6:
                pairs.add(block_row)
        for r, c in zip(a_rows, a_cols):
            if not (int(r) // 4 in pairs and int(c) // 4 in (k1, k2)):
                a_elems[(int(r), int(c))] = None
        for block_row in sorted(pairs):
            for position in range(16):
                r, c = divmod(position, 4)
                if 4 * block_row + r < m and rng.random() < 0.7:
                    value = self.small_ints(1)[0]
                    a_elems[(4 * block_row + r, 4 * k1 + c)] = value
                    a_elems[(4 * block_row + r, 4 * k2 + c)] = value
        rest = [key for key, value in a_elems.items() if value is None]
        for key, value in zip(rest, self.small_ints(len(rest))):
            a_elems[key] = value
        keys = sorted(a_elems)
        a = to_bcsr([r for r, _ in keys], [c for _, c in keys],
                    to_bits(dtype, np.array([a_elems[key] for key in keys])), m, k, dtype,
                    rng=rng)
        return a, b

    # command kinds with their variants

    def make_spmv(self, dtype):
        if self.rng.random() < self.profile.high:
            self.variant = "high"
            return self.make_spmv_high(dtype)
        return super().make_spmv(dtype)

    def make_spgemm(self, dtype):
        roll = self.rng.random()
        if roll < self.profile.high:
            self.variant = "high"
            d, reads = self.make_gemm_high(dtype, True)
        elif roll < self.profile.high + self.profile.cancel:
            self.variant = "cancel"
            d, reads = self.gemm_from(dtype, *self.cancel_operands(dtype), True)
        else:
            d, reads = self.gemm_operands(dtype, True)
        d.opcode = SPGEMM
        d.cap = self.pick_cap(self.probe_count(d))
        mb = ceil4(d.m)
        d.c_rowptr = self.output(8 * (mb + 1), 8)
        d.c_colidx = self.output(4 * d.cap, 4)
        d.c_values = self.output(16 * out_bytes(dtype) * d.cap)
        return d, reads, set(beats_of(d.c_rowptr, 8 * (mb + 1)))

    def make_symbolic(self, dtype):
        if self.rng.random() < self.profile.high:
            self.variant = "high"
            d, reads = self.make_gemm_high(dtype, False)
            d.opcode = SYMBOLIC
            d.dtype = int(self.rng.integers(0, 16))
            mb = ceil4(d.m)
            d.p = self.output(8 * (mb + 1), 8)
            return d, reads, set(beats_of(d.p, 8 * (mb + 1)))
        return super().make_symbolic(dtype)

    def make_to_bcsr(self, dtype):
        if self.rng.random() < self.profile.high:
            self.variant = "high"
            return self.make_convert_high(dtype, False)
        return super().make_to_bcsr(dtype)

    def make_to_csr(self, dtype):
        if self.rng.random() < self.profile.high:
            self.variant = "high"
            return self.make_convert_high(dtype, True)
        return super().make_to_csr(dtype)

    def command(self, kind, dtype):
        self.variant = ""
        d, reads, writes = super().command(kind, dtype)
        label = kind + ("_" + self.variant if self.variant else "")
        self.tally[label] = self.tally.get(label, 0) + 1
        return d, reads, writes

    # queues

    def outstanding(self, q):
        return self.case.queues.queues[q].seq - (self.waited[q] - self.base[q])

    def quiet_queue(self, exclude=()):
        # an enabled queue with nothing outstanding in the model
        choices = [q for q in sorted(self.enabled - self.paused) if q not in exclude]
        if not choices:
            return None
        q = choices[int(self.rng.integers(0, len(choices)))]
        self.drain(q)
        if self.case.queues.queues[q].halted:
            self.case.resume(q)
        return q

    def room(self, exclude):
        return [q for q in sorted(self.enabled) if q not in exclude and q not in self.paused
                and self.outstanding(q) < self.limit[q]]

    def side_traffic(self, exclude, count):
        # commands on other queues that run beside the one of interest, without a model step
        for _ in range(count):
            open_queues = self.room(exclude)
            if not open_queues:
                return
            q = open_queues[int(self.rng.integers(0, len(open_queues)))]
            kind = KINDS[int(self.rng.integers(0, len(KINDS)))]
            dtype = TYPES[int(self.rng.integers(0, len(TYPES)))]
            d, reads, writes = self.command(kind, dtype)
            self.inject(d, reads, writes)
            self.case.comment("beside: %s %s on queue %x" % (kind, TYPE_NAMES[dtype], q))
            self.case.post(q, d)

    def race_abort(self, kind, dtype, index):
        q = self.quiet_queue()
        if q is None:
            return False
        d, _, _ = self.command(kind, dtype)
        if self.dry_status(d) != OK:
            # a victim that halts could not converge with the ABORTED outcome
            self.discard(kind)
            return False
        victims = [(kind, dtype, d)]
        while len(victims) < 3 and self.rng.random() < self.profile.behind:
            other = KINDS[int(self.rng.integers(0, len(KINDS)))]
            other_type = TYPES[int(self.rng.integers(0, len(TYPES)))]
            behind, _, _ = self.command(other, other_type)
            if self.dry_status(behind) != OK:
                self.discard(other)
                break
            victims.append((other, other_type, behind))
        case = self.case
        delay = int(self.rng.integers(0, 3000))
        case.comment("command %d: %s on queue %x, aborted %d cycles after the first doorbell" % (
            index, ", ".join("%s %s" % (k, TYPE_NAMES[t]) for k, t, _ in victims), q, delay))
        for _, _, victim in victims:
            case.post(q, victim)
        self.side_traffic({q}, int(self.rng.integers(0, 3)))
        case.line("delay %d" % delay)

        # the abort races the commands: each record is ABORTED or the command's own outcome, and
        # every record behind an ABORTED one is ABORTED too
        state = case.queues.queues[q]
        assert len(state.pending) == len(victims)
        first = len(case.records[q])
        while state.pending:
            seq, desc = state.pending.pop(0)
            outcome = case.queues.engine.run(desc, case.queues.mem, case.bad_reads,
                                             case.bad_writes)
            assert outcome.status == OK and outcome.other is None, outcome
            outcome.other = Outcome(status=ABORTED)
            case.expect(case.queues._complete(q, seq, desc, outcome))
        for record in range(first + 1, len(case.records[q])):
            case.follows.add((q, record))

        # a doorbell is refused while the queue is ABORTING, so the records are awaited first
        case.abort(q)
        self.wait(q)
        self.races += 1
        self.behind += len(victims) - 1
        return True

    def discard(self, kind):
        label = kind + ("_" + self.variant if self.variant else "")
        self.counts[kind] -= 1
        self.tally[label] -= 1

    def may_read_beats(self, d):
        engine = Engine(ALL_OPCODES)
        engine.run(d, self.case.model.copy())
        beats = set()
        for base, size in operand_arrays(d):
            if size <= 0 or size > 1 << 16:
                continue
            first = base & ~(GRANULE - 1)
            for beat in range(first, align_up(base + size, GRANULE), BEAT):
                if beat not in engine.reads and may_read(d, beat):
                    beats.add(beat)
        return sorted(beats)

    def may_read_error(self, kind, dtype, index):
        q = self.quiet_queue()
        if q is None:
            return False
        d, _, _ = self.command(kind, dtype)
        if self.variant == "high":
            self.discard(kind)
            return False
        status = self.dry_status(d)
        beats = self.may_read_beats(d) if status in (OK, OVERFLOW) else []
        if not beats:
            self.discard(kind)
            return False
        # the value blocks of SPGEMM's A whose B row is empty first, as in the review case
        a_values = [b for b in beats if d.opcode == SPGEMM and d.a_nnz and
                    d.a_values <= b < d.a_values + 16 * in_bytes(dtype) * d.a_nnz]
        pool = a_values if a_values and self.rng.random() < 0.7 else beats
        beat = pool[int(self.rng.integers(0, len(pool)))]
        outcome = Engine(ALL_OPCODES).run(d, self.case.model.copy(), {beat})
        assert outcome.status == status and outcome.other is not None, (kind, hex(beat))
        case = self.case
        case.bad_reads.add(beat)
        case.line("rd_err %x" % beat)
        case.comment("command %d: %s %s on queue %x, SLVERR on may-read beat %x"
                     % (index, kind, TYPE_NAMES[dtype], q, beat))
        case.post(q, d)
        self.side_traffic({q}, int(self.rng.integers(0, 3)))
        case.settle()
        record = len(case.records[q]) - 1
        assert case.records[q][record][0][0] == case.queues.queues[q].seq - 1
        self.wait(q)
        # either outcome leaves the queue enabled after the resume
        case.resume(q)
        self.converged.add((q, record))
        self.uncertain_error = True
        self.mays += 1
        return True

    # reset in mid-traffic

    def sync_all(self):
        for q in sorted(self.parked):
            self.drain(q)
        for q in range(QUEUES):
            self.drain(q)
        self.case.settle()
        for q in range(QUEUES):
            self.wait(q)
        self.case.wait_idle()

    def post_doomed(self, q, d):
        case = self.case
        assert not descriptor_faults(d, ALL_OPCODES)
        case.line("post %x " % q + " ".join("%08x" % w for w in d.words()))
        case.regions += output_regions(d)
        state = case.queues.queues[q]
        state.pending.append((state.seq, d))
        state.seq += 1
        self.doomed += 1

    def reset_midstream(self, index):
        case = self.case
        rng = self.rng
        self.sync_all()
        queues = [q for q in sorted(self.enabled)]
        chosen = [queues[int(i)] for i in rng.choice(len(queues), min(len(queues), 3),
                                                     replace=False)]
        case.comment("before command %d: commands cut off by a reset" % index)
        for q in chosen:
            for _ in range(int(rng.integers(1, 3))):
                kind = KINDS[int(rng.integers(0, len(KINDS)))]
                d, _, _ = self.command(kind, TYPES[int(rng.integers(0, len(TYPES)))])
                self.discard(kind)
                self.post_doomed(q, d)
        case.line("delay %d" % int(rng.integers(100, 4000)))
        case.line("reset %d" % int(rng.integers(1, 20)))
        for state in case.queues.queues:
            for _, desc in state.pending:
                case.undefined += output_regions(desc)
        case.queues.queues = [QueueState() for _ in case.queues.queues]
        case.queues.pointer = QUEUES - 1
        case.queues.served = None
        wait = int(rng.integers(0, 7))
        if wait:
            case.line("delay %d" % wait)

        case.comment("registers cleared, then every queue set up again")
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
        resets = set(int(i) for i in rng.choice(range(6, profile.commands - 3), profile.resets,
                                                replace=False)) if profile.resets else set()

        for index, (kind, dtype) in enumerate(order):
            if index in resets:
                self.reset_midstream(index)
            if rng.random() < profile.stall:
                case.line("stall %d %d" % (rng.choice([0, 5, 10, 30, 50, 75]),
                                           rng.choice([0, 5, 10, 30, 50, 75])))
            if rng.random() < 0.1:
                q = int(rng.integers(0, QUEUES))
                case.weight(q, int(rng.integers(1, 16)))
            if rng.random() < profile.pause:
                self.toggle()
            roll = rng.random()
            if roll < profile.race and self.race_abort(kind, dtype, index):
                continue
            if profile.race <= roll < profile.race + profile.may and \
                    self.may_read_error(kind, dtype, index):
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

        for q in sorted(self.parked):
            self.drain(q, keep_parked=False)
        for q in range(QUEUES):
            self.drain(q)
        case.settle()
        for q in range(QUEUES):
            self.wait(q)
        case.wait_idle()
        self.final_checks()
        return case

    def final_checks(self):
        case = self.case
        statuses, recent = [], []
        for q in range(QUEUES):
            state = case.queues.queues[q]
            records = case.records.get(q, [])
            since = len(records) - self.base[q]
            case.apb_read(queue_reg(q, Q_SEQ), state.seq)
            case.apb_read(queue_reg(q, Q_CPL_WRITE), since % self.ring[q], 0xFFFF)
            mode = 2 if state.halted else int(state.enable)
            case.apb_read(queue_reg(q, Q_STATUS), mode, 0x001F0103)
            case.total(q)
            statuses += [words[1] >> 16 & 0xF for words, _ in records]
            # a record with two permitted outcomes says nothing certain about ERR_STATUS
            recent += [words[1] >> 16 & 0xF
                       for index, (words, _) in enumerate(records) if index >= self.base[q] and
                       (q, index) not in case.others]
        failed = any(status in ERROR_STATUSES for status in recent)
        if failed or not self.uncertain_error:
            case.apb_read(REG_ERR_STATUS, int(failed), 0x1)
        case.apb_write(REG_ERR_CLEAR, 0)
        case.apb_read(REG_ERR_STATUS, 0, 0x1)
        tally = {}
        for status in statuses:
            tally[status] = tally.get(status, 0) + 1
        case.notes.append("commands " + " ".join("%s=%d" % item
                                                 for item in sorted(self.tally.items())))
        case.notes.append("statuses " + " ".join("%d=%d" % item for item in sorted(tally.items())))
        case.notes.append("bus errors %d, aborts racing a command %d with %d pending behind, errors "
                          "on may-read beats %d, resets %d, commands cut off by resets %d"
                          % (self.errors, self.races, self.behind, self.mays, self.resets,
                             self.doomed))
        assert sum(self.counts.values()) == len(statuses), (self.counts, len(statuses))


FAST_MEMORY = "+rd_latency=0 +rd_jitter=0 +wr_latency=0 +wr_jitter=0"
NO_INTERLEAVE = "+rd_interleave=0 +rd_jitter=400"
SLOW_WRITE = "+wr_latency=400 +wr_jitter=300"
SLOW_READ = "+rd_latency=1000 +rd_jitter=500"
STALLS = "+rd_stall=30 +wr_stall=30"
JITTER = "+rd_latency=50 +rd_jitter=600 +wr_jitter=200"

STRESS = (
    # name, seed, profile, memory timing
    ("alder", 8101, StressProfile(36), ""),
    ("birch", 8102, StressProfile(36, race=0.2), STALLS),
    ("cedar", 8103, StressProfile(34, may=0.15), FAST_MEMORY),
    ("dogwood", 8104, StressProfile(34, resets=2), NO_INTERLEAVE),
    ("elm", 8105, StressProfile(36, read_errors=0.2, write_errors=0.1), SLOW_WRITE),
    ("fir", 8106, StressProfile(32, high=0.3), ""),
    ("ginkgo", 8107, StressProfile(36, cancel=0.6, short_cap=0.4), JITTER),
    ("hazel", 8108, StressProfile(34, park=0.2, park_abort=0.15, race=0.15), SLOW_READ),
    ("juniper", 8109, StressProfile(36, size=48, empty=0.6), STALLS),
    ("larch", 8110, StressProfile(34, resets=2, race=0.15, may=0.1), FAST_MEMORY),
    ("maple", 8111, StressProfile(36, pause=0.15, sync=0.15), NO_INTERLEAVE),
    ("oak", 8112, StressProfile(36, read_errors=0.18, may=0.12), JITTER),
    ("poplar", 8113, StressProfile(32, high=0.25, cancel=0.5), SLOW_WRITE),
    ("rowan", 8114, StressProfile(36, race=0.18, resets=2, stall=0.5), ""),
    ("spruce", 8115, StressProfile(34, vector=1200, write_errors=0.12), STALLS),
    ("willow", 8116, StressProfile(36, may=0.12, race=0.12, high=0.15), JITTER),
)

PLUSARGS = {"stress_mix_" + name: (timing + " +action_limit=2000000").strip()
            for name, _, _, timing in STRESS}


def case_stress(name, seed, profile):
    return Stress("stress_mix_" + name, seed, profile).run()


def stress_cases():
    for name, seed, profile, _ in STRESS:
        yield lambda name=name, seed=seed, profile=profile: case_stress(name, seed, profile)


def seed_main(description, prefix, table, draw_profile, build):
    import argparse
    import os

    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", default="build/cases")
    parser.add_argument("--seeds", required=True, help="first:last")
    parser.add_argument("--list", help="append their test lines to this file")
    args = parser.parse_args()
    first, last = (int(v) for v in args.seeds.split(":"))
    timings = [timing for _, _, _, timing in table]
    lines = []
    for seed in range(first, last + 1):
        name = "%s_s%d" % (prefix, seed)
        profile = draw_profile(np.random.default_rng(seed + 1))
        build(name, seed, profile).run().write(args.out)
        timing = timings[seed % len(timings)]
        lines.append("%s +case=%s/%s +seed=%d %s +action_limit=2000000\n"
                     % (name, args.out, name, seed, timing))
        print(name)
    if args.list:
        with open(os.path.expanduser(args.list), "a") as out:
            out.writelines(lines)


def draw_stress(draw):
    return StressProfile(36, size=int(draw.choice([40, 48, 64])),
                         vector=int(draw.choice([600, 1200, 2000])),
                         race=float(draw.uniform(0.1, 0.3)), may=float(draw.uniform(0.05, 0.2)),
                         resets=int(draw.integers(1, 4)), high=float(draw.uniform(0.05, 0.3)),
                         short_cap=float(draw.uniform(0.1, 0.4)))


def main():
    seed_main("write extra stress cases at given seeds", "stress_mix", STRESS, draw_stress, Stress)


if __name__ == "__main__":
    main()
