import numpy as np

from irz_case import (Q_CPL_WRITE, Q_SEQ, Q_STATUS, REG_ERR_CLEAR, REG_ERR_STATUS, Case,
                      align_up, queue_reg)
from irz_matrix import random_pattern, random_values, to_bcsr, to_csr
from irz_memory import BEAT, beats_of
from irz_model import (ALL_OPCODES, AXPY, BAD_COLIDX, BAD_DESCRIPTOR, BAD_ROWPTR, BOUNDS, CONVERT,
                       DOT, FLAG_IRQ, FLAG_TO_CSR, READ_ERROR, SPGEMM, SPMM, SPMV, SYMBOLIC,
                       WRITE_ERROR, Descriptor, Engine, ceil4, descriptor_faults)
from irz_numeric import (BF16, FP32, FP64, INT8, MASK32, TYPE_NAMES, encode_scalar, in_bytes,
                         in_numpy, out_bytes)

TYPES = (FP64, FP32, BF16, INT8)
KINDS = ("spmv", "spmm", "spgemm", "symbolic", "to_bcsr", "to_csr", "dot", "axpy")
QUEUES = 16
GRANULE = 256
RING_SLOTS = 8
ERROR_STATUSES = (BAD_DESCRIPTOR, READ_ERROR, WRITE_ERROR, BOUNDS, BAD_ROWPTR, BAD_COLIDX)

NEG_ZERO = {FP64: 1 << 63, FP32: 1 << 31, BF16: 1 << 15, INT8: 0}
SPECIALS = {
    FP64: [0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000123, 0x7FF0000000000001,
           0x7FE0000000000000, 0x0000000000000003],
    FP32: [0x7F800000, 0xFF800000, 0x7FC00123, 0x7F800001, 0x7F000000, 0x00000003],
    BF16: [0x7F80, 0xFF80, 0x7FC3, 0x7F81, 0x7F00, 0x0003],
}
ALPHAS = (1.0, -0.5, 1.5, 2.0, -0.75)
BETAS = (0.0, -0.0, 1.0, -1.25, 0.5)

# far outputs for dry runs that only count the result
PROBE_OUTPUTS = dict(c_rowptr=0x7E00_0000_0000, c_colidx=0x7E40_0000_0000,
                     c_values=0x7E80_0000_0000, cap=1 << 32)

# unused fields of each command, filled with garbage on some descriptors
UNUSED = {
    "spmv": ("n", "ldb", "ldc", "b_colidx", "c_colidx", "c_values", "cap"),
    "spmm": ("b_colidx", "c_colidx", "c_values", "cap"),
    "spgemm": ("ldb", "ldc"),
    "symbolic": ("ldb", "ldc", "a_values", "b_values", "c_colidx", "c_values", "cap"),
    "to_bcsr": ("n", "ldb", "ldc", "b_rowptr", "b_colidx", "b_values", "b_nnz"),
    "to_csr": ("n", "ldb", "ldc", "b_rowptr", "b_colidx", "b_values", "b_nnz"),
    "dot": ("k", "n", "ldb", "ldc", "a_rowptr", "a_colidx", "a_values", "a_nnz", "b_values",
            "b_nnz", "c_colidx", "c_values", "cap"),
    "axpy": ("k", "n", "ldb", "ldc", "a_rowptr", "a_colidx", "a_values", "a_nnz", "b_colidx",
             "b_nnz", "c_colidx", "c_values", "cap"),
}
NARROW = ("m", "k", "n", "ldb", "ldc")


def raw_bytes(np_type, raw):
    return np.asarray(raw).astype(np.dtype(np_type).newbyteorder("<")).tobytes()


def out_numpy(dtype):
    return np.uint64 if dtype == FP64 else np.uint32


def scalar_is_zero(dtype, bits):
    if dtype == FP64:
        return bits & ~NEG_ZERO[FP64] == 0
    return bits & MASK32 & ~(0 if dtype == INT8 else NEG_ZERO[FP32]) == 0


class Profile:
    def __init__(self, commands, size=40, vector=600, read_errors=0.12, write_errors=0.05,
                 park=0.12, park_abort=0.08, sync=0.08, stall=0.25, garbage=0.4, pause=0.06):
        self.commands = commands
        self.size = size
        self.vector = vector
        self.read_errors = read_errors
        self.write_errors = write_errors
        self.park = park
        self.park_abort = park_abort
        self.sync = sync
        self.stall = stall
        self.garbage = garbage
        self.pause = pause


class Stream:
    def __init__(self, name, seed, profile):
        self.case = Case(name, seed, build=ALL_OPCODES)
        self.rng = self.case.rng
        self.profile = profile
        self.waited = [0] * QUEUES
        self.parked = set()
        self.paused = set()
        self.enabled = set()
        self.ring = {}
        self.limit = {}
        self.errors = 0
        self.counts = {}

    # placement

    def shift(self, unit):
        return unit * int(self.rng.integers(0, BEAT // unit)) if unit < BEAT else 0

    def place(self, data, unit=BEAT):
        shift = self.shift(unit)
        pad = self.rng.integers(0, 256, shift, dtype=np.uint8).tobytes()
        return self.case.place(pad + bytes(data)) + shift

    def output(self, size, unit=BEAT, initial=None):
        shift = self.shift(unit)
        addr = self.case.output(size + shift) + shift
        if initial is not None:
            self.case.put(addr, initial)
        return addr

    # operands

    def dim(self, limit=None):
        return int(self.rng.integers(1, (limit or self.profile.size) + 1))

    def values(self, dtype, count):
        raw = random_values(self.rng, dtype, count)
        if dtype != INT8 and count and self.rng.random() < 0.1:
            raw[int(self.rng.integers(0, count))] = SPECIALS[dtype][int(self.rng.integers(0, 6))]
        return raw

    def pattern(self, dtype, m, k):
        density = float(self.rng.uniform(0.05, 0.45))
        rows, cols, _ = random_pattern(self.rng, m, k, density, dtype)
        return rows, cols, self.values(dtype, len(rows))

    def bcsr(self, dtype, m, k, zeros=False):
        rows, cols, raw = self.pattern(dtype, m, k)
        if zeros and len(raw):
            raw[::5] = 0
            raw[2::7] = NEG_ZERO[dtype]
        return to_bcsr(rows, cols, raw, m, k, dtype, rng=self.rng)

    def place_bcsr(self, matrix, with_values=True):
        rowptr = self.place(raw_bytes(np.uint64, matrix.rowptr), 8)
        colidx = self.place(raw_bytes(np.uint32, matrix.colidx), 4)
        values = self.place(raw_bytes(in_numpy(matrix.dtype), matrix.values)) if with_values else 0
        return rowptr, colidx, values

    def scalars(self, dtype):
        if dtype == INT8:
            alpha = int(self.rng.integers(-4, 5)) or 1
            beta = int(self.rng.choice([0, 0, 1, -2, 3]))
        else:
            alpha = float(self.rng.choice(ALPHAS))
            beta = float(self.rng.choice(BETAS))
        return encode_scalar(dtype, alpha), encode_scalar(dtype, beta)

    def old_output(self, dtype, count, read):
        if not read:
            nan = 0x7FF4000000000001 if dtype == FP64 else 0x7FA00001
            return raw_bytes(out_numpy(dtype), np.full(count, nan, dtype=out_numpy(dtype)))
        if dtype == INT8:
            raw = self.rng.integers(-1000, 1000, count).astype(np.int32).view(np.uint32)
        elif dtype == FP64:
            raw = self.rng.standard_normal(count).view(np.uint64)
        else:
            raw = self.rng.standard_normal(count).astype(np.float32).view(np.uint32)
        return raw_bytes(out_numpy(dtype), raw)

    # beats a run must read

    def block_beats(self, base, e, rowptr, colidx, rows, cols, keep=None):
        beats = set()
        for row in range(len(rowptr) - 1):
            for p in range(int(rowptr[row]), int(rowptr[row + 1])):
                if keep is not None and not keep(p):
                    continue
                for position in range(16):
                    r, c = divmod(position, 4)
                    if 4 * row + r < rows and 4 * int(colidx[p]) + c < cols:
                        beats.add((base + (16 * p + position) * e) & ~(BEAT - 1))
        return beats

    def meta_beats(self, rowptr_addr, colidx_addr, matrix):
        beats = set(beats_of(rowptr_addr, 8 * len(matrix.rowptr)))
        beats.update(beats_of(colidx_addr, 4 * matrix.nnzb))
        return beats

    # commands, each with its must-read and must-write beats

    def make_spmv(self, dtype):
        m, k = self.dim(), self.dim()
        e, o = in_bytes(dtype), out_bytes(dtype)
        a = self.bcsr(dtype, m, k)
        rowptr, colidx, values = self.place_bcsr(a)
        x = self.place(raw_bytes(in_numpy(dtype), self.values(dtype, k)))
        alpha, beta = self.scalars(dtype)
        read_y = not scalar_is_zero(dtype, beta)
        y = self.output(m * o, BEAT, self.old_output(dtype, m, read_y))
        d = Descriptor(opcode=SPMV, dtype=dtype, m=m, k=k, a_rowptr=rowptr, a_colidx=colidx,
                       a_values=values, a_nnz=a.nnzb).set(x=x, y=y, alpha=alpha, beta=beta)
        reads = self.meta_beats(rowptr, colidx, a)
        reads |= self.block_beats(values, e, a.rowptr, a.colidx, m, k)
        for block in set(int(c) for c in a.colidx):
            reads.update(beats_of(x + 4 * block * e, min(4, k - 4 * block) * e))
        if read_y:
            reads.update(beats_of(y, m * o))
        return d, reads, set(beats_of(y, m * o))

    def make_spmm(self, dtype):
        m, k, n = self.dim(24), self.dim(24), self.dim()
        ldb, ldc = n + int(self.rng.integers(0, 7)), n + int(self.rng.integers(0, 7))
        e, o = in_bytes(dtype), out_bytes(dtype)
        a = self.bcsr(dtype, m, k)
        rowptr, colidx, values = self.place_bcsr(a)
        dense_b = self.place(raw_bytes(in_numpy(dtype), self.values(dtype, (k - 1) * ldb + n)))
        alpha, beta = self.scalars(dtype)
        read_c = not scalar_is_zero(dtype, beta)
        span = (m - 1) * ldc + n
        dense_c = self.output(span * o, BEAT, self.old_output(dtype, span, read_c))
        d = Descriptor(opcode=SPMM, dtype=dtype, m=m, k=k, n=n, ldb=ldb, ldc=ldc, a_rowptr=rowptr,
                       a_colidx=colidx, a_values=values, a_nnz=a.nnzb)
        d.set(dense_b=dense_b, dense_c=dense_c, alpha=alpha, beta=beta)
        reads = self.meta_beats(rowptr, colidx, a)
        reads |= self.block_beats(values, e, a.rowptr, a.colidx, m, k)
        for block in set(int(c) for c in a.colidx):
            for kcol in range(4 * block, min(4 * block + 4, k)):
                reads.update(beats_of(dense_b + e * kcol * ldb, n * e))
        rows = [beats_of(dense_c + o * i * ldc, n * o) for i in range(m)]
        if read_c:
            for row in rows:
                reads.update(row)
        return d, reads, set(rows[int(self.rng.integers(0, m))])

    def gemm_operands(self, dtype, with_values):
        m, k, n = self.dim(), self.dim(), self.dim()
        a = self.bcsr(dtype, m, k)
        b = self.bcsr(dtype, k, n)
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
            # an A block takes part only when its B row holds blocks
            full = {kb for kb in used if b.rowptr[kb + 1] > b.rowptr[kb]}
            reads |= self.block_beats(a_val, e, a.rowptr, a.colidx, m, k,
                                      lambda p: int(a.colidx[p]) in full)
            reads |= self.block_beats(b_val, e, b.rowptr, b.colidx, k, n,
                                      lambda p: self.row_of(b, p) in used)
        return d, reads

    @staticmethod
    def row_of(matrix, p):
        return int(np.searchsorted(matrix.rowptr.astype(np.int64), p, side="right")) - 1

    def probe_count(self, d):
        probe = Descriptor(**d.__dict__)
        probe.set(**PROBE_OUTPUTS)
        return Engine(ALL_OPCODES).run(probe, self.case.model.copy()).count

    def pick_cap(self, count):
        if count and self.rng.random() < 0.15:
            return count - int(self.rng.integers(1, count + 1))
        return count + int(self.rng.integers(0, 4))

    def make_spgemm(self, dtype):
        d, reads = self.gemm_operands(dtype, True)
        d.opcode = SPGEMM
        d.cap = self.pick_cap(self.probe_count(d))
        mb = ceil4(d.m)
        d.c_rowptr = self.output(8 * (mb + 1), 8)
        d.c_colidx = self.output(4 * d.cap, 4)
        d.c_values = self.output(16 * out_bytes(dtype) * d.cap)
        return d, reads, set(beats_of(d.c_rowptr, 8 * (mb + 1)))

    def make_symbolic(self, dtype):
        d, reads = self.gemm_operands(dtype, False)
        d.opcode = SYMBOLIC
        d.dtype = int(self.rng.integers(0, 16))
        mb = ceil4(d.m)
        d.p = self.output(8 * (mb + 1), 8)
        return d, reads, set(beats_of(d.p, 8 * (mb + 1)))

    def make_to_bcsr(self, dtype):
        m, k = self.dim(), self.dim()
        e = in_bytes(dtype)
        rows, cols, raw = self.pattern(dtype, m, k)
        if len(raw):
            raw[::5] = 0
            raw[2::7] = NEG_ZERO[dtype]
        csr = to_csr(rows, cols, raw, m, k, dtype)
        d = Descriptor(opcode=CONVERT, dtype=dtype, m=m, k=k, a_nnz=csr.nnz)
        d.a_rowptr = self.place(raw_bytes(np.uint64, csr.rowptr), 8)
        d.a_colidx = self.place(raw_bytes(np.uint32, csr.colidx), 4)
        d.a_values = self.place(raw_bytes(in_numpy(dtype), csr.values), e)
        blocks = len(set(zip((np.asarray(rows) // 4).tolist(), (np.asarray(cols) // 4).tolist())))
        d.cap = self.pick_cap(blocks)
        mb = ceil4(m)
        d.c_rowptr = self.output(8 * (mb + 1), 8)
        d.c_colidx = self.output(4 * d.cap, 4)
        d.c_values = self.output(16 * e * d.cap)
        reads = set(beats_of(d.a_rowptr, 8 * (m + 1)))
        reads.update(beats_of(d.a_colidx, 4 * csr.nnz))
        reads.update(beats_of(d.a_values, e * csr.nnz))
        return d, reads, set(beats_of(d.c_rowptr, 8 * (mb + 1)))

    def make_to_csr(self, dtype):
        m, k = self.dim(), self.dim()
        e = in_bytes(dtype)
        a = self.bcsr(dtype, m, k, zeros=True)
        if a.nnzb > 2 and self.rng.random() < 0.5:
            a.values.reshape(-1, 16)[a.nnzb // 2] = 0
        rowptr, colidx, values = self.place_bcsr(a)
        d = Descriptor(opcode=CONVERT, dtype=dtype, flags=FLAG_TO_CSR, m=m, k=k, a_rowptr=rowptr,
                       a_colidx=colidx, a_values=values, a_nnz=a.nnzb)
        d.cap = self.pick_cap(self.probe_count(d))
        d.c_rowptr = self.output(8 * (m + 1), 8)
        d.c_colidx = self.output(4 * d.cap, 4)
        d.c_values = self.output(e * d.cap, e)
        reads = self.meta_beats(rowptr, colidx, a)
        reads |= self.block_beats(values, e, a.rowptr, a.colidx, m, k)
        return d, reads, set(beats_of(d.c_rowptr, 8 * (m + 1)))

    def make_dot(self, dtype):
        m = self.dim(self.profile.vector)
        e = in_bytes(dtype)
        x = self.place(raw_bytes(in_numpy(dtype), self.values(dtype, m)))
        y = self.place(raw_bytes(in_numpy(dtype), self.values(dtype, m)))
        result = self.output(8, 8)
        d = Descriptor(opcode=DOT, dtype=dtype, m=m).set(x=x, dot_y=y, result=result)
        reads = set(beats_of(x, m * e)) | set(beats_of(y, m * e))
        return d, reads, set(beats_of(result, 8))

    def make_axpy(self, dtype):
        m = self.dim(self.profile.vector)
        e, o = in_bytes(dtype), out_bytes(dtype)
        x = self.place(raw_bytes(in_numpy(dtype), self.values(dtype, m)))
        y = self.output(m * o, BEAT, self.old_output(dtype, m, True))
        alpha, _ = self.scalars(dtype)
        d = Descriptor(opcode=AXPY, dtype=dtype, m=m).set(x=x, y=y, alpha=alpha)
        reads = set(beats_of(x, m * e)) | set(beats_of(y, m * o))
        return d, reads, set(beats_of(y, m * o))

    def scramble(self, kind, d):
        # fields the command ignores, the reserved word and the high word of a narrow scalar
        rng = self.rng
        for name in UNUSED[kind]:
            if name in NARROW:
                setattr(d, name, int(rng.integers(0, 1 << 32)))
            else:
                high = int(rng.integers(0, 1 << 32))
                setattr(d, name, high << 32 | int(rng.integers(0, 1 << 32)))
        d.reserved = int(rng.integers(0, 1 << 32))
        d.flags |= int(rng.integers(0, 1 << 30)) << 2
        if kind != "to_bcsr" and kind != "to_csr":
            d.flags |= int(rng.integers(0, 2)) << 1
        if d.dtype in (FP32, BF16, INT8) and kind in ("spmv", "spmm", "axpy"):
            d.alpha |= int(rng.integers(0, 1 << 32)) << 32
            if kind != "axpy":
                d.beta |= int(rng.integers(0, 1 << 32)) << 32

    def command(self, kind, dtype):
        # every command owns whole 256-byte granules, so an error beat of one command never
        # shares a granule with the arrays of another
        self.case.cursor = align_up(self.case.cursor, GRANULE) + GRANULE
        d, reads, writes = getattr(self, "make_" + kind)(dtype)
        self.case.cursor = align_up(self.case.cursor, GRANULE)
        d.tag = int(self.rng.integers(0, 1 << 16))
        if self.rng.random() < 0.3:
            d.flags |= FLAG_IRQ
        if self.rng.random() < self.profile.garbage:
            self.scramble(kind, d)
        assert not descriptor_faults(d, ALL_OPCODES), (kind, descriptor_faults(d, ALL_OPCODES))
        self.counts[kind] = self.counts.get(kind, 0) + 1
        return d, reads, writes

    # bus errors

    def dry_status(self, d, bad_reads=(), bad_writes=()):
        return Engine(ALL_OPCODES).run(d, self.case.model.copy(), bad_reads, bad_writes).status

    def inject(self, d, reads, writes):
        # until the model takes both outcomes of a may-read beat, read errors go only on beats
        # that every run must read
        roll = self.rng.random()
        if roll < self.profile.read_errors:
            beat = sorted(reads)[int(self.rng.integers(0, len(reads)))]
            assert self.dry_status(d, {beat}) == READ_ERROR, hex(beat)
            self.case.bad_reads.add(beat)
            kind = "rd_decerr" if self.rng.random() < 0.2 else "rd_err"
            self.case.line("%s %x" % (kind, beat))
            self.errors += 1
            return True
        if roll < self.profile.read_errors + self.profile.write_errors:
            # half of the write errors go to port 0 when the command writes there
            pool = sorted(writes)
            low = [beat for beat in pool if not beat & 0x100]
            if low and self.rng.random() < 0.5:
                pool = low
            beat = pool[int(self.rng.integers(0, len(pool)))]
            assert self.dry_status(d, (), {beat}) == WRITE_ERROR, hex(beat)
            self.case.bad_writes.add(beat)
            self.case.line("wr_err %x" % beat)
            self.errors += 1
            return True
        return False

    # queues

    def setup(self):
        case = self.case
        rng = self.rng
        order = [int(q) for q in rng.permutation(QUEUES)]
        self.parked = set(order[:int(rng.integers(2, 4))])
        case.line("irqen %x" % int(rng.integers(0, 1 << 17)))
        for q in range(QUEUES):
            self.ring[q] = int(rng.integers(2, 13))
            self.limit[q] = int(rng.integers(2, RING_SLOTS + 1))
            case.cpl(q, self.ring[q])
            case.weight(q, int(rng.integers(1, 16)))
        for q in order:
            if q not in self.parked:
                case.enable(q)
                self.enabled.add(q)

    def outstanding(self, q):
        return self.case.queues.queues[q].seq - self.waited[q]

    def wait(self, q):
        records = len(self.case.records.get(q, []))
        if records > self.waited[q]:
            # enable a paused queue before waiting on it, because the model settles without timing
            # and may count descriptors that the engine had not dispatched before the disable
            if q in self.paused:
                self.case.enable(q)
                self.paused.discard(q)
            self.case.wait_records(q)
            self.waited[q] = records

    def abort(self, q):
        self.case.abort(q)
        self.wait(q)

    def drain(self, q, keep_parked=True):
        # runs until queue q has nothing pending, by resume, abort or enable
        case = self.case
        state = case.queues.queues[q]
        while True:
            case.settle()
            self.wait(q)
            if not state.pending:
                return
            if q in self.paused:
                case.enable(q)
                self.paused.discard(q)
            elif q in self.parked:
                if keep_parked or self.rng.random() < 0.5:
                    self.abort(q)
                else:
                    case.enable(q)
                    self.parked.discard(q)
                    self.enabled.add(q)
            elif state.halted:
                if self.rng.random() < 0.65:
                    case.resume(q)
                else:
                    self.abort(q)

    def toggle(self):
        # a paused queue is only ever enabled again, never aborted, because some of its
        # descriptors may have been dispatched before the disable
        if self.paused and self.rng.random() < 0.6:
            q = sorted(self.paused)[int(self.rng.integers(0, len(self.paused)))]
            self.case.enable(q)
            self.paused.discard(q)
            return
        running = sorted(self.enabled - self.paused)
        q = running[int(self.rng.integers(0, len(running)))]
        self.case.enable(q, False)
        self.paused.add(q)

    def pick_queue(self):
        open_parked = [q for q in sorted(self.parked) if self.outstanding(q) < RING_SLOTS]
        if open_parked and self.rng.random() < self.profile.park:
            return open_parked[int(self.rng.integers(0, len(open_parked)))]
        active = sorted(self.enabled)
        return active[int(self.rng.integers(0, len(active)))]

    def abort_parked(self):
        waiting = [q for q in sorted(self.parked) if self.case.queues.queues[q].pending]
        if waiting:
            q = waiting[int(self.rng.integers(0, len(waiting)))]
            self.case.comment("abort of queue %x with pending descriptors" % q)
            self.abort(q)
            return True
        return False

    def run(self):
        case = self.case
        rng = self.rng
        profile = self.profile
        self.setup()
        if profile.commands > 40:
            case.line("perf_begin %s" % case.name)

        combos = [(kind, dtype) for kind in KINDS for dtype in TYPES]
        order = [combos[i] for i in rng.permutation(len(combos))]
        while len(order) < profile.commands:
            order.append(combos[int(rng.integers(0, len(combos)))])
        order = order[:profile.commands]

        for index, (kind, dtype) in enumerate(order):
            if rng.random() < profile.stall:
                case.line("stall %d %d" % (rng.choice([0, 5, 10, 30, 50, 75]),
                                           rng.choice([0, 5, 10, 30, 50, 75])))
            if rng.random() < 0.1:
                q = int(rng.integers(0, QUEUES))
                case.weight(q, int(rng.integers(1, 16)))
            if rng.random() < profile.pause:
                self.toggle()
            q = self.pick_queue()
            if self.outstanding(q) >= self.limit[q]:
                self.drain(q)
            d, reads, writes = self.command(kind, dtype)
            faulty = self.inject(d, reads, writes)
            case.comment("command %d: %s %s on queue %x" % (index, kind, TYPE_NAMES[dtype], q))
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
        if profile.commands > 40:
            # the length of the stream in cycles, with no target
            case.line("perf_end %s 0 0" % case.name)
        self.final_checks()
        return case

    def final_checks(self):
        case = self.case
        statuses = []
        for q in range(QUEUES):
            state = case.queues.queues[q]
            records = len(case.records.get(q, []))
            case.apb_read(queue_reg(q, Q_SEQ), state.seq)
            case.apb_read(queue_reg(q, Q_CPL_WRITE), records % self.ring[q], 0xFFFF)
            mode = 2 if state.halted else int(state.enable)
            case.apb_read(queue_reg(q, Q_STATUS), mode, 0x001F0103)
            case.total(q)
            statuses += [words[1] >> 16 & 0xF for words, _ in case.records.get(q, [])]
        failed = any(status in ERROR_STATUSES for status in statuses)
        case.apb_read(REG_ERR_STATUS, int(failed), 0x1)
        case.apb_write(REG_ERR_CLEAR, 0)
        case.apb_read(REG_ERR_STATUS, 0, 0x1)
        tally = {}
        for status in statuses:
            tally[status] = tally.get(status, 0) + 1
        commands = " ".join("%s=%d" % item for item in sorted(self.counts.items()))
        case.notes.append("commands " + commands)
        case.notes.append("statuses " + " ".join("%d=%d" % item for item in sorted(tally.items())))
        case.notes.append("bus errors %d" % self.errors)
        assert sum(self.counts.values()) == len(statuses)


def case_stream(name, seed, profile):
    return Stream(name, seed, profile).run()


TEST_STREAMS = (
    ("stream_mixed_a", 7101, Profile(36)),
    ("stream_mixed_b", 7102, Profile(32)),
    ("stream_errors_a", 7103, Profile(34, read_errors=0.25, write_errors=0.1)),
    ("stream_aborts_a", 7104, Profile(32, park=0.2, park_abort=0.15)),
)

PERF_STREAMS = tuple(
    ("stream_long_%s" % letter, 7200 + index,
     Profile(80, size=48, read_errors=0.08 + 0.04 * (index % 3), park=0.08 + 0.02 * (index % 4)))
    for index, letter in enumerate("abcdefghijkl"))


FAST_MEMORY = "+rd_latency=0 +rd_jitter=0 +wr_latency=0 +wr_jitter=0"
NO_INTERLEAVE = "+rd_interleave=0 +rd_jitter=400"
SLOW_WRITE = "+wr_latency=400 +wr_jitter=300"
SLOW_READ = "+rd_latency=1000 +rd_jitter=500"

# memory timing of the test lines, beside the stall lines of the scripts
PLUSARGS = {
    "stream_mixed_a": "+action_limit=2000000",
    "stream_mixed_b": NO_INTERLEAVE + " +action_limit=2000000",
    "stream_errors_a": FAST_MEMORY + " +action_limit=2000000",
    "stream_aborts_a": SLOW_WRITE + " +action_limit=2000000",
}
for index, (name, _, _) in enumerate(PERF_STREAMS):
    timing = ("", NO_INTERLEAVE, FAST_MEMORY, SLOW_WRITE, SLOW_READ)[index % 5]
    PLUSARGS[name] = (timing + " +action_limit=4000000").strip()


def stream_cases():
    for name, seed, profile in TEST_STREAMS:
        yield lambda name=name, seed=seed, profile=profile: case_stream(name, seed, profile)


def stream_perf_cases():
    return [lambda name=name, seed=seed, profile=profile: case_stream(name, seed, profile)
            for name, seed, profile in PERF_STREAMS]
