from dataclasses import dataclass, field

import numpy as np

from irz_memory import BEAT, Memory, beats_of
from irz_numeric import (BF16, FP32, FP64, INT8, MASK32, Arith, in_bytes,
                         in_numpy, out_bytes, scalar_bits)

SPMV = 1
SPMM = 2
SPGEMM = 3
SYMBOLIC = 4
CONVERT = 5
DOT = 6
AXPY = 7
ALL_OPCODES = frozenset(range(1, 8))
DEFAULT_BUILD = ALL_OPCODES

OK = 0
BAD_DESCRIPTOR = 1
READ_ERROR = 2
WRITE_ERROR = 3
BOUNDS = 4
BAD_ROWPTR = 5
BAD_COLIDX = 6
OVERFLOW = 7
ABORTED = 8

FLAG_IRQ = 1
FLAG_TO_CSR = 2

DIM_LIMIT = 1 << 31
COUNT_LIMIT = 1 << 32
ADDR_TOP = (1 << 64) - 1
GRANULE = 256

WIDE_FIELDS = ("a_rowptr", "a_colidx", "a_values", "a_nnz", "b_rowptr", "b_colidx",
               "b_values", "b_nnz", "c_rowptr", "c_colidx", "c_values", "cap")

# operand names of the shared 64-bit fields
ALIASES = {"x": "b_rowptr", "dense_b": "b_rowptr", "dot_y": "b_colidx", "alpha": "b_values",
           "beta": "b_nnz", "y": "c_rowptr", "dense_c": "c_rowptr", "p": "c_rowptr",
           "result": "c_rowptr"}


@dataclass
class Descriptor:
    opcode: int = SPMV
    dtype: int = FP32
    tag: int = 0
    flags: int = 0
    m: int = 0
    k: int = 0
    n: int = 0
    ldb: int = 0
    ldc: int = 0
    reserved: int = 0
    a_rowptr: int = 0
    a_colidx: int = 0
    a_values: int = 0
    a_nnz: int = 0
    b_rowptr: int = 0
    b_colidx: int = 0
    b_values: int = 0
    b_nnz: int = 0
    c_rowptr: int = 0
    c_colidx: int = 0
    c_values: int = 0
    cap: int = 0

    def __getattr__(self, name):
        if name in ALIASES:
            return getattr(self, ALIASES[name])
        raise AttributeError(name)

    def __setattr__(self, name, value):
        super().__setattr__(ALIASES.get(name, name), value)

    def set(self, **fields):
        for name, value in fields.items():
            setattr(self, ALIASES.get(name, name), value)
        return self

    def words(self):
        out = [(self.opcode & 0xFF) | ((self.dtype & 0xF) << 8) | ((self.tag & 0xFFFF) << 16),
               self.flags, self.m, self.k, self.n, self.ldb, self.ldc, self.reserved]
        for name in WIDE_FIELDS:
            value = getattr(self, name)
            out += [value & MASK32, (value >> 32) & MASK32]
        return [w & MASK32 for w in out]

    @classmethod
    def from_words(cls, words):
        d = cls(opcode=words[0] & 0xFF, dtype=(words[0] >> 8) & 0xF, tag=words[0] >> 16,
                flags=words[1], m=words[2], k=words[3], n=words[4], ldb=words[5],
                ldc=words[6], reserved=words[7])
        for index, name in enumerate(WIDE_FIELDS):
            setattr(d, name, words[8 + 2 * index] | (words[9 + 2 * index] << 32))
        return d


@dataclass
class Outcome:
    status: int = OK
    count: int = 0
    result: int = 0
    err_addr: int = 0
    invalid: bool = False
    overflow: bool = False
    errors: list = field(default_factory=list)
    other: object = None

    def record_words(self, seq, tag, opcode, phase):
        word1 = ((tag & 0xFFFF) | (self.status << 16) | ((opcode & 0xF) << 20)
                 | (int(self.invalid) << 24) | (int(self.overflow) << 25) | (phase << 31))
        return [seq & MASK32, word1,
                self.count & MASK32, self.count >> 32,
                self.result & MASK32, self.result >> 32,
                self.err_addr & MASK32, self.err_addr >> 32]


SPMM_CHUNK = 512


def ceil4(value):
    return (value + 3) // 4


class CommandError(Exception):
    def __init__(self, status, addr, errors=None):
        super().__init__(status, addr)
        self.status = status
        self.addr = addr
        self.errors = errors or [(status, addr)]


# descriptor check

def output_regions(d):
    mb = ceil4(d.m)
    if d.opcode in (SPMV, AXPY):
        return [(d.y, d.m * out_bytes(d.dtype))]
    if d.opcode == SPMM:
        return [(d.dense_c, ((d.m - 1) * d.ldc + d.n) * out_bytes(d.dtype))]
    if d.opcode == SPGEMM:
        return [(d.c_rowptr, 8 * (mb + 1)), (d.c_colidx, 4 * d.cap),
                (d.c_values, 16 * out_bytes(d.dtype) * d.cap)]
    if d.opcode == SYMBOLIC:
        return [(d.p, 8 * (mb + 1))]
    if d.opcode == CONVERT:
        e = in_bytes(d.dtype)
        if d.flags & FLAG_TO_CSR:
            return [(d.c_rowptr, 8 * (d.m + 1)), (d.c_colidx, 4 * d.cap), (d.c_values, e * d.cap)]
        return [(d.c_rowptr, 8 * (mb + 1)), (d.c_colidx, 4 * d.cap), (d.c_values, 16 * e * d.cap)]
    if d.opcode == DOT:
        return [(d.result, 8)]
    return []


def beta_is_zero(d):
    if d.dtype == FP64:
        return d.beta & ~(1 << 63) == 0
    if d.dtype == INT8:
        return d.beta & MASK32 == 0
    return d.beta & 0x7FFFFFFF == 0


def operand_arrays(d):
    """(base, bytes) of every array the command reads, as the descriptor declares it."""
    mb, kb = ceil4(d.m), ceil4(d.k)
    e = in_bytes(d.dtype) if d.dtype <= 3 else 1
    o = out_bytes(d.dtype) if d.dtype <= 3 else 8
    bcsr_a = [(d.a_rowptr, 8 * (mb + 1)), (d.a_colidx, 4 * d.a_nnz),
              (d.a_values, 16 * e * d.a_nnz)]
    if d.opcode == SPMV:
        return bcsr_a + [(d.x, e * d.k)] + ([] if beta_is_zero(d) else [(d.y, o * d.m)])
    if d.opcode == SPMM:
        dense_c = [] if beta_is_zero(d) else [(d.dense_c, ((d.m - 1) * d.ldc + d.n) * o)]
        return bcsr_a + [(d.dense_b, ((d.k - 1) * d.ldb + d.n) * e)] + dense_c
    if d.opcode == SPGEMM:
        return bcsr_a + [(d.b_rowptr, 8 * (kb + 1)), (d.b_colidx, 4 * d.b_nnz),
                         (d.b_values, 16 * e * d.b_nnz)]
    if d.opcode == SYMBOLIC:
        return bcsr_a[:2] + [(d.b_rowptr, 8 * (kb + 1)), (d.b_colidx, 4 * d.b_nnz)]
    if d.opcode == CONVERT:
        if d.flags & FLAG_TO_CSR:
            return bcsr_a
        return [(d.a_rowptr, 8 * (d.m + 1)), (d.a_colidx, 4 * d.a_nnz), (d.a_values, e * d.a_nnz)]
    if d.opcode == DOT:
        return [(d.x, e * d.m), (d.dot_y, e * d.m)]
    if d.opcode == AXPY:
        return [(d.x, e * d.m), (d.y, o * d.m)]
    return []


def may_read(d, beat):
    """A beat in a 256-byte granule that holds a byte of an operand array may be read."""
    granule = beat & ~(GRANULE - 1)
    arrays = operand_arrays(d)
    if d.opcode == SPMM:
        # dense B is read only where it must be
        arrays = arrays[:3] + arrays[4:]
    return any(size > 0 and granule < base + size and base < granule + GRANULE
               for base, size in arrays)


def _alignments(d):
    e = in_bytes(d.dtype) if d.dtype <= 3 else 1
    bcsr_a = [(d.a_rowptr, 8), (d.a_colidx, 4), (d.a_values, 64)]
    if d.opcode == SPMV:
        return bcsr_a + [(d.x, 64), (d.y, 64)]
    if d.opcode == SPMM:
        return bcsr_a + [(d.dense_b, 64), (d.dense_c, 64)]
    if d.opcode == SPGEMM:
        return bcsr_a + [(d.b_rowptr, 8), (d.b_colidx, 4), (d.b_values, 64),
                         (d.c_rowptr, 8), (d.c_colidx, 4), (d.c_values, 64)]
    if d.opcode == SYMBOLIC:
        return [(d.a_rowptr, 8), (d.a_colidx, 4), (d.b_rowptr, 8), (d.b_colidx, 4), (d.p, 8)]
    if d.opcode == CONVERT:
        if d.flags & FLAG_TO_CSR:
            return bcsr_a + [(d.c_rowptr, 8), (d.c_colidx, 4), (d.c_values, e)]
        return [(d.a_rowptr, 8), (d.a_colidx, 4), (d.a_values, e),
                (d.c_rowptr, 8), (d.c_colidx, 4), (d.c_values, 64)]
    if d.opcode == DOT:
        return [(d.x, 64), (d.dot_y, 64), (d.result, 8)]
    return [(d.x, 64), (d.y, 64)]


def descriptor_faults(d, build=DEFAULT_BUILD):
    faults = []
    if d.opcode not in ALL_OPCODES:
        return ["opcode"]
    if d.opcode not in build:
        faults.append("build")
    if d.opcode != SYMBOLIC and d.dtype > 3:
        faults.append("type")
        return faults
    dims = {SPMV: "mk", CONVERT: "mk", SPMM: "mkn", SPGEMM: "mkn", SYMBOLIC: "mkn",
            DOT: "m", AXPY: "m"}[d.opcode]
    for name in dims:
        value = getattr(d, name)
        if value == 0 or value > DIM_LIMIT:
            faults.append("dim_" + name)
    if d.opcode == SPMM and (d.ldb < d.n or d.ldc < d.n):
        faults.append("leading_dimension")
    counts = {SPMV: ["a_nnz"], SPMM: ["a_nnz"], SPGEMM: ["a_nnz", "b_nnz", "cap"],
              SYMBOLIC: ["a_nnz", "b_nnz"], CONVERT: ["a_nnz", "cap"]}.get(d.opcode, [])
    for name in counts:
        if getattr(d, name) > COUNT_LIMIT:
            faults.append("count_" + name)
    if any(addr % align for addr, align in _alignments(d)):
        faults.append("alignment")
    if faults:
        return faults
    for base, size in operand_arrays(d):
        if size > 0 and base + size - 1 > ADDR_TOP:
            faults.append("operand")
    for base, size in output_regions(d):
        if size > 0 and base + size - 1 > ADDR_TOP:
            faults.append("region")
    return faults


# metadata

def check_rowptr(rowptr, nnz, base):
    errors = []
    if rowptr[0] != 0:
        errors.append((BAD_ROWPTR, base))
    for i in range(len(rowptr) - 1):
        if rowptr[i + 1] < rowptr[i]:
            errors.append((BAD_ROWPTR, base + 8 * (i + 1)))
    if rowptr[-1] != nnz:
        errors.append((BAD_ROWPTR, base + 8 * (len(rowptr) - 1)))
    return errors


def check_colidx(rowptr, colidx, rows, limit, base):
    errors = []
    for row in rows:
        start = int(rowptr[row])
        end = int(rowptr[row + 1])
        for p in range(start, min(end, len(colidx))):
            if colidx[p] >= limit or (p > start and colidx[p] <= colidx[p - 1]):
                errors.append((BAD_COLIDX, base + 4 * p))
    return errors


class Sparse:
    def __init__(self, mem, rowptr_addr, colidx_addr, values_addr, rows, nnz, elem, per_entry):
        self.rowptr_addr = rowptr_addr
        self.colidx_addr = colidx_addr
        self.values_addr = values_addr
        self.rows = rows
        self.nnz = nnz
        self.rowptr = [int(v) for v in mem.read_array(rowptr_addr, rows + 1, np.uint64)]
        self.mem = mem
        self.elem = elem
        self.per_entry = per_entry
        self.colidx = None

    def check(self, limit):
        errors = check_rowptr(self.rowptr, self.nnz, self.rowptr_addr)
        span = min(self.nnz, max(self.rowptr))
        self.colidx = [int(v) for v in self.mem.read_array(self.colidx_addr, span, np.uint32)]
        return errors + check_colidx(self.rowptr, self.colidx, range(self.rows), limit,
                                     self.colidx_addr)

    def row(self, index):
        return range(self.rowptr[index], self.rowptr[index + 1])

    def read_beats(self):
        beats = set(beats_of(self.rowptr_addr, 8 * (self.rows + 1)))
        beats.update(beats_of(self.colidx_addr, 4 * self.nnz))
        beats.update(beats_of(self.values_addr, self.nnz * self.per_entry * self.elem))
        return beats

    def values(self, dtype, positions=None):
        np_type = in_numpy(dtype)
        size = self.per_entry * self.elem
        if positions is None:
            raw = self.mem.read_array(self.values_addr, self.nnz * self.per_entry, np_type)
            return raw.reshape(self.nnz, self.per_entry)
        out = np.zeros((len(positions), self.per_entry), dtype=np_type)
        for index, p in enumerate(positions):
            out[index] = self.mem.read_array(self.values_addr + p * size, self.per_entry, np_type)
        return out


def _raise_first(errors):
    if errors:
        status, addr = errors[0]
        raise CommandError(status, addr, errors)


# engine

class Engine:
    # bad_reads and bad_writes hold beat addresses that answer with an error

    def __init__(self, build=DEFAULT_BUILD):
        self.build = frozenset(build)

    def run(self, words_or_desc, mem, bad_reads=(), bad_writes=()):
        d = words_or_desc if isinstance(words_or_desc, Descriptor) \
            else Descriptor.from_words(words_or_desc)
        if descriptor_faults(d, self.build):
            return Outcome(status=BAD_DESCRIPTOR)
        self.bad_reads = set(bad_reads)
        self.bad_writes = set(bad_writes)
        self.reads = set()
        staging = Memory()
        self.staging = staging
        self.staging_mask = {}
        handler = {SPMV: self._spmv, SPMM: self._spmm, SPGEMM: self._spgemm,
                   SYMBOLIC: self._symbolic, CONVERT: self._convert, DOT: self._dot,
                   AXPY: self._axpy}[d.opcode]
        try:
            outcome = handler(d, mem)
        except CommandError as error:
            return Outcome(status=error.status, err_addr=error.addr, errors=error.errors)
        faults = sorted(self.reads & self.bad_reads)
        if faults:
            return Outcome(status=READ_ERROR, err_addr=faults[0],
                           errors=[(READ_ERROR, a) for a in faults])

        # an error on a beat the command may read, but need not, allows either outcome
        optional = sorted(beat for beat in self.bad_reads - self.reads if may_read(d, beat))
        if optional:
            outcome.other = Outcome(status=READ_ERROR, err_addr=optional[0],
                                    errors=[(READ_ERROR, a) for a in optional])
        faults = sorted(set(staging.beats) & self.bad_writes)
        if faults:
            return Outcome(status=WRITE_ERROR, err_addr=faults[0],
                           errors=[(WRITE_ERROR, a) for a in faults])
        for addr, line in staging.beats.items():
            mask = self.staging_mask[addr]
            target = bytearray(mem.read(addr, BEAT))
            for index in range(BEAT):
                if mask >> index & 1:
                    target[index] = line[index]
            mem.write(addr, target)
        return outcome

    # writes go to a staging image first so an error leaves memory untouched

    def _write(self, addr, data):
        data = bytes(data)
        self.staging.write(addr, data)
        for offset in range(len(data)):
            beat = (addr + offset) & ~(BEAT - 1)
            self.staging_mask[beat] = self.staging_mask.get(beat, 0) | 1 << ((addr + offset) - beat)

    def _read_vector(self, mem, base, count, elem, np_type):
        self.reads.update(beats_of(base, count * elem))
        return mem.read_array(base, count, np_type)

    # spmv and spmm

    def _bcsr_a(self, d, mem, kb):
        a = Sparse(mem, d.a_rowptr, d.a_colidx, d.a_values, ceil4(d.m), d.a_nnz,
                   in_bytes(d.dtype), 16)
        _raise_first(a.check(kb))
        self.reads.update(a.read_beats())
        return a

    def _spmv(self, d, mem):
        arith = Arith(d.dtype)
        e, o = in_bytes(d.dtype), out_bytes(d.dtype)
        mb, kb = ceil4(d.m), ceil4(d.k)
        a = self._bcsr_a(d, mem, kb)
        values = arith.load_inputs(a.values(d.dtype).reshape(-1)) if a.nnz else []

        x = {}
        for block in sorted(set(a.colidx)):
            cols = min(4, d.k - 4 * block)
            raw = self._read_vector(mem, d.x + 4 * block * e, cols, e, in_numpy(d.dtype))
            for kk, value in enumerate(arith.load_inputs(raw)):
                x[4 * block + kk] = value

        alpha = arith.from_bits(scalar_bits(d.dtype, d.alpha))
        beta = arith.from_bits(scalar_bits(d.dtype, d.beta))
        beta_zero = arith.is_zero(beta)
        if not beta_zero:
            raw_old = self._read_vector(mem, d.y, d.m, o, np.uint64 if o == 8 else np.uint32)
            y_old = arith.load_outputs(raw_old)

        out = np.zeros(d.m, dtype=np.uint64 if o == 8 else np.uint32)
        for row in range(mb):
            for r in range(min(4, d.m - 4 * row)):
                i = 4 * row + r
                pairs = []
                for p in a.row(row):
                    base_col = 4 * a.colidx[p]
                    base_val = 16 * p + 4 * r
                    for kk in range(min(4, d.k - base_col)):
                        pairs.append((values[base_val + kk], x[base_col + kk]))
                s = arith.chain(pairs)
                y = arith.finish(alpha, s, beta, (lambda i=i: y_old[i]) if not beta_zero else None)
                out[i] = arith.bits(y)
        self._write(d.y, out.astype(out.dtype.newbyteorder("<")).tobytes())
        invalid, overflow = arith.collect_flags()
        return Outcome(invalid=invalid, overflow=overflow)

    def _spmm(self, d, mem):
        arith = Arith(d.dtype)
        e, o = in_bytes(d.dtype), out_bytes(d.dtype)
        out_type = np.uint64 if o == 8 else np.uint32
        mb, kb = ceil4(d.m), ceil4(d.k)
        a = self._bcsr_a(d, mem, kb)
        values = arith.load_inputs(a.values(d.dtype).reshape(-1)) if a.nnz else []

        # B rows stay raw and are converted one column chunk at a time, so a wide B with long
        # A rows fits in memory
        b_raw = {}
        for block in sorted(set(a.colidx)):
            for kk in range(min(4, d.k - 4 * block)):
                kcol = 4 * block + kk
                b_raw[kcol] = self._read_vector(mem, d.dense_b + e * kcol * d.ldb, d.n, e,
                                                in_numpy(d.dtype))

        alpha = arith.from_bits(scalar_bits(d.dtype, d.alpha))
        beta = arith.from_bits(scalar_bits(d.dtype, d.beta))
        beta_zero = arith.is_zero(beta)
        for row in range(mb):
            rows = range(4 * row, min(4 * row + 4, d.m))
            outs = {i: np.zeros(d.n, dtype=out_type) for i in rows}
            olds = {}
            if not beta_zero:
                for i in rows:
                    olds[i] = self._read_vector(mem, d.dense_c + o * i * d.ldc, d.n, o, out_type)
            kcols = [(p, 4 * a.colidx[p] + kk) for p in a.row(row)
                     for kk in range(min(4, d.k - 4 * a.colidx[p]))]
            for first in range(0, d.n, SPMM_CHUNK):
                last = min(first + SPMM_CHUNK, d.n)
                b_rows = {kcol: arith.load_inputs(b_raw[kcol][first:last])
                          for kcol in sorted({kcol for _, kcol in kcols})}
                for i in rows:
                    r = i - 4 * row
                    terms = [(values[16 * p + 4 * r + kcol % 4], b_rows[kcol]) for p, kcol in kcols]
                    if not beta_zero:
                        c_old = arith.load_outputs(olds[i][first:last])
                    for j in range(last - first):
                        s = arith.chain([(av, brow[j]) for av, brow in terms])
                        old = (lambda j=j: c_old[j]) if not beta_zero else None
                        outs[i][first + j] = arith.bits(arith.finish(alpha, s, beta, old))
            for i in rows:
                out = outs[i]
                self._write(d.dense_c + o * i * d.ldc,
                            out.astype(out.dtype.newbyteorder("<")).tobytes())
        invalid, overflow = arith.collect_flags()
        return Outcome(invalid=invalid, overflow=overflow)

    # spgemm and symbolic

    def _operands_ab(self, d, mem, with_values):
        mb, kb, nb = ceil4(d.m), ceil4(d.k), ceil4(d.n)
        e = in_bytes(d.dtype) if d.dtype <= 3 else 1
        a = Sparse(mem, d.a_rowptr, d.a_colidx, d.a_values, mb, d.a_nnz, e, 16)
        _raise_first(a.check(kb))
        b = Sparse(mem, d.b_rowptr, d.b_colidx, d.b_values, kb, d.b_nnz, e, 16)
        used = sorted(set(a.colidx))

        # only the pointer pairs of referenced B rows are checked
        errors = []
        for kblock in used:
            self.reads.update(beats_of(d.b_rowptr + 8 * kblock, 16))
            if kblock == 0 and b.rowptr[0] != 0:
                errors.append((BAD_ROWPTR, d.b_rowptr))
            if b.rowptr[kblock + 1] < b.rowptr[kblock] or b.rowptr[kblock + 1] > b.nnz:
                errors.append((BAD_ROWPTR, d.b_rowptr + 8 * (kblock + 1)))
            if kblock == kb - 1 and b.rowptr[kb] != b.nnz:
                errors.append((BAD_ROWPTR, d.b_rowptr + 8 * kb))
        _raise_first(errors)
        b.colidx = {}
        colidx_errors = []
        for kblock in used:
            start, end = b.rowptr[kblock], b.rowptr[kblock + 1]
            raw = [int(v) for v in mem.read_array(d.b_colidx + 4 * start, end - start, np.uint32)]
            for offset, col in enumerate(raw):
                b.colidx[start + offset] = col
                if col >= nb or (offset > 0 and col <= raw[offset - 1]):
                    colidx_errors.append((BAD_COLIDX, d.b_colidx + 4 * (start + offset)))
            self.reads.update(beats_of(d.b_colidx + 4 * start, 4 * (end - start)))
            if with_values:
                self.reads.update(beats_of(d.b_values + 16 * e * start, 16 * e * (end - start)))
        _raise_first(colidx_errors)
        self.reads.update(beats_of(a.rowptr_addr, 8 * (mb + 1)))
        self.reads.update(beats_of(a.colidx_addr, 4 * a.nnz))
        if with_values:
            for p in range(a.nnz):
                kblock = a.colidx[p]
                if b.rowptr[kblock + 1] > b.rowptr[kblock]:
                    self.reads.update(beats_of(a.values_addr + 16 * e * p, 16 * e))
        return a, b

    def _structure(self, a, b, mb):
        rows = []
        for row in range(mb):
            columns = {}
            for p in a.row(row):
                kblock = a.colidx[p]
                for q in b.row(kblock):
                    columns.setdefault(b.colidx[q], []).append((p, q))
            rows.append(columns)
        return rows

    def _symbolic(self, d, mem):
        mb = ceil4(d.m)
        a, b = self._operands_ab(d, mem, with_values=False)
        rows = self._structure(a, b, mb)
        pointers = [0]
        for columns in rows:
            pointers.append(pointers[-1] + len(columns))
        self._write(d.p, np.array(pointers, dtype="<u8").tobytes())
        return Outcome(count=pointers[-1])

    def _spgemm(self, d, mem):
        arith = Arith(d.dtype)
        o = out_bytes(d.dtype)
        out_type = np.uint64 if o == 8 else np.uint32
        mb = ceil4(d.m)
        a, b = self._operands_ab(d, mem, with_values=True)
        rows = self._structure(a, b, mb)
        a_values = {}
        b_values = {}

        def block_of(store, sparse, p):
            if p not in store:
                raw = sparse.values(d.dtype, [p])[0]
                store[p] = arith.load_inputs(raw)
            return store[p]

        kept = []
        pointers = [0]
        for row, columns in enumerate(rows):
            for col in sorted(columns):
                out = np.zeros(16, dtype=out_type)
                inside = []
                for r in range(min(4, d.m - 4 * row)):
                    for c in range(min(4, d.n - 4 * col)):
                        pairs = []
                        for p, q in columns[col]:
                            av = block_of(a_values, a, p)
                            bv = block_of(b_values, b, q)
                            kbase = 4 * a.colidx[p]
                            for kk in range(min(4, d.k - kbase)):
                                pairs.append((av[4 * r + kk], bv[4 * kk + c]))
                        s = arith.chain(pairs)
                        out[4 * r + c] = arith.bits(s)
                        inside.append(arith.is_zero(s))
                if not all(inside):
                    kept.append((col, out))
            pointers.append(len(kept))

        count = len(kept)
        self._write(d.c_rowptr, np.array(pointers, dtype="<u8").tobytes())
        written = kept[:d.cap]
        if written:
            self._write(d.c_colidx, np.array([c for c, _ in written], dtype="<u4").tobytes())
            self._write(d.c_values, b"".join(v.astype(v.dtype.newbyteorder("<")).tobytes()
                                             for _, v in written))
        invalid, overflow = arith.collect_flags()
        status = OVERFLOW if count > d.cap else OK
        return Outcome(status=status, count=count, invalid=invalid, overflow=overflow)

    # convert

    def _convert(self, d, mem):
        if d.flags & FLAG_TO_CSR:
            return self._convert_to_csr(d, mem)
        return self._convert_to_bcsr(d, mem)

    def _convert_to_bcsr(self, d, mem):
        e = in_bytes(d.dtype)
        np_type = in_numpy(d.dtype)
        mb = ceil4(d.m)
        src = Sparse(mem, d.a_rowptr, d.a_colidx, d.a_values, d.m, d.a_nnz, e, 1)
        _raise_first(src.check(d.k))
        self.reads.update(src.read_beats())
        values = src.values(d.dtype).reshape(-1)

        pointers = [0]
        blocks = []
        for row in range(mb):
            found = {}
            for r in range(min(4, d.m - 4 * row)):
                for p in src.row(4 * row + r):
                    col = src.colidx[p]
                    block = found.setdefault(col // 4, np.zeros(16, dtype=np_type))
                    block[4 * r + col % 4] = values[p]
            for col in sorted(found):
                blocks.append((col, found[col]))
            pointers.append(len(blocks))

        self._write(d.c_rowptr, np.array(pointers, dtype="<u8").tobytes())
        written = blocks[:d.cap]
        if written:
            self._write(d.c_colidx, np.array([c for c, _ in written], dtype="<u4").tobytes())
            self._write(d.c_values, b"".join(v.astype(np.dtype(np_type).newbyteorder("<")).tobytes()
                                             for _, v in written))
        status = OVERFLOW if len(blocks) > d.cap else OK
        return Outcome(status=status, count=len(blocks))

    def _convert_to_csr(self, d, mem):
        e = in_bytes(d.dtype)
        np_type = in_numpy(d.dtype)
        mb, kb = ceil4(d.m), ceil4(d.k)
        src = Sparse(mem, d.a_rowptr, d.a_colidx, d.a_values, mb, d.a_nnz, e, 16)
        _raise_first(src.check(kb))
        self.reads.update(src.read_beats())
        values = src.values(d.dtype)
        sign_free = {FP64: 0x7FFFFFFFFFFFFFFF, FP32: 0x7FFFFFFF, BF16: 0x7FFF, INT8: 0xFF}[d.dtype]

        pointers = [0]
        columns = []
        entries = []
        for i in range(d.m):
            row, r = divmod(i, 4)
            for p in src.row(row):
                base_col = 4 * src.colidx[p]
                for kk in range(min(4, d.k - base_col)):
                    value = values[p][4 * r + kk]
                    if int(value) & sign_free == 0:
                        continue
                    columns.append(base_col + kk)
                    entries.append(value)
            pointers.append(len(columns))

        self._write(d.c_rowptr, np.array(pointers, dtype="<u8").tobytes())
        limit = min(d.cap, len(columns))
        if limit:
            self._write(d.c_colidx, np.array(columns[:limit], dtype="<u4").tobytes())
            self._write(d.c_values, np.array(entries[:limit], dtype=np_type)
                        .astype(np.dtype(np_type).newbyteorder("<")).tobytes())
        status = OVERFLOW if len(columns) > d.cap else OK
        return Outcome(status=status, count=len(columns))

    # vector unit

    def _dot(self, d, mem):
        arith = Arith(d.dtype)
        e = in_bytes(d.dtype)
        xs = arith.load_inputs(self._read_vector(mem, d.x, d.m, e, in_numpy(d.dtype)))
        ys = arith.load_inputs(self._read_vector(mem, d.dot_y, d.m, e, in_numpy(d.dtype)))
        result = arith.bits(arith.chain(zip(xs, ys)))
        self._write(d.result, result.to_bytes(8, "little"))
        invalid, overflow = arith.collect_flags()
        return Outcome(result=result, invalid=invalid, overflow=overflow)

    def _axpy(self, d, mem):
        arith = Arith(d.dtype)
        e, o = in_bytes(d.dtype), out_bytes(d.dtype)
        out_type = np.uint64 if o == 8 else np.uint32
        xs = arith.load_inputs(self._read_vector(mem, d.x, d.m, e, in_numpy(d.dtype)))
        ys = arith.load_outputs(self._read_vector(mem, d.y, d.m, o, out_type))
        alpha = arith.from_bits(scalar_bits(d.dtype, d.alpha))
        out = np.array([arith.bits(arith.step(alpha, x, y)) for x, y in zip(xs, ys)], dtype=out_type)
        self._write(d.y, out.astype(out.dtype.newbyteorder("<")).tobytes())
        invalid, overflow = arith.collect_flags()
        return Outcome(invalid=invalid, overflow=overflow)

    # minimum read traffic of an spmv, for the performance target

    @staticmethod
    def spmv_useful_beats(d, mem):
        e = in_bytes(d.dtype)
        mb = ceil4(d.m)
        rowptr = mem.read_array(d.a_rowptr, mb + 1, np.uint64)
        nnz = int(rowptr[-1])
        colidx = mem.read_array(d.a_colidx, nnz, np.uint32)
        beats = len(beats_of(d.a_rowptr, 8 * (mb + 1)))
        beats += len(beats_of(d.a_colidx, 4 * nnz))
        beats += len(beats_of(d.a_values, 16 * e * nnz))
        x_beats = set()
        for block in np.unique(colidx):
            x_beats.update(beats_of(d.x + 4 * int(block) * e, min(4, d.k - 4 * int(block)) * e))
        return beats + len(x_beats)


# queues

@dataclass
class QueueState:
    enable: bool = False
    weight: int = 1
    halted: bool = False
    seq: int = 0
    pending: list = field(default_factory=list)
    ring_base: int = 0
    ring_size: int = 0
    records: int = 0


@dataclass
class Completion:
    queue: int
    index: int
    seq: int
    words: list
    outcome: Outcome
    desc: Descriptor
    slot: int
    phase: int


class CommandQueues:
    # no timing: the host is taken to consume records as they arrive, so a ring
    # of two or more slots never blocks dispatch for good

    def __init__(self, mem, engine=None, queues=16):
        self.mem = mem
        self.engine = engine or Engine()
        self.queues = [QueueState() for _ in range(queues)]
        self.pointer = queues - 1
        self.served = None
        self.completions = []

    def program_ring(self, q, base, size):
        state = self.queues[q]
        state.ring_base, state.ring_size, state.records = base, size, 0

    def commit(self, q, desc):
        state = self.queues[q]
        if len(state.pending) >= 8:
            raise ValueError("ring of queue %d is full" % q)
        seq = state.seq
        state.pending.append((seq, desc))
        state.seq = (state.seq + 1) & MASK32
        return seq

    def resume(self, q):
        self.queues[q].halted = False

    def abort(self, q):
        state = self.queues[q]
        done = [self._complete(q, seq, desc, Outcome(status=ABORTED)) for seq, desc in state.pending]
        state.pending = []
        state.halted = False
        return done

    def _eligible(self, q):
        state = self.queues[q]
        return state.enable and not state.halted and state.pending and state.ring_size >= 2

    def _pick(self):
        count = len(self.queues)
        p, c = self.pointer, self.served
        if c is not None and self._eligible(p) and c < self.queues[p].weight:
            self.served = c + 1
            return p
        for step in range(1, count + 1):
            q = (p + step) % count
            if self._eligible(q):
                self.pointer, self.served = q, 1
                return q
        return None

    def _complete(self, q, seq, desc, outcome):
        state = self.queues[q]
        index = state.records
        slot = index % state.ring_size if state.ring_size else 0
        phase = 1 - (index // state.ring_size) % 2 if state.ring_size else 1
        words = outcome.record_words(seq, desc.tag, desc.opcode, phase)
        if state.ring_size:
            self.mem.write(state.ring_base + 32 * slot,
                           b"".join(w.to_bytes(4, "little") for w in words))
        state.records += 1
        done = Completion(q, index, seq, words, outcome, desc, slot, phase)
        self.completions.append(done)
        return done

    def step(self, bad_reads=(), bad_writes=()):
        q = self._pick()
        if q is None:
            return None
        state = self.queues[q]
        seq, desc = state.pending.pop(0)
        outcome = self.engine.run(desc, self.mem, bad_reads, bad_writes)
        if outcome.status != OK:
            state.halted = True
        return self._complete(q, seq, desc, outcome)

    def run(self, bad_reads=(), bad_writes=()):
        done = []
        while True:
            item = self.step(bad_reads, bad_writes)
            if item is None:
                return done
            done.append(item)
