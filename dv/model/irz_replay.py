#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from irz_memory import BEAT, Memory
from irz_model import ALL_OPCODES, DEFAULT_BUILD, CommandQueues, Descriptor, Engine


def read_memory(path):
    mem = Memory()
    with open(path) as lines:
        for line in lines:
            if line.startswith("#") or not line.strip():
                continue
            addr, data = line.split()
            mem.write(int(addr, 16), bytes(reversed(bytes.fromhex(data))))
    return mem


def replay(folder, build=DEFAULT_BUILD):
    """runs a case's script through the queue model; returns (memory, {queue: [record words]})

    An abort is taken to find no command running, and a reset drops every
    pending descriptor, so cases that kill a running command do not replay.
    """
    mem = read_memory(os.path.join(folder, "mem.txt"))
    queues = CommandQueues(mem, Engine(build))
    bad_reads, bad_writes = set(), set()
    records = {}

    def settle():
        for done in queues.run(bad_reads, bad_writes):
            records.setdefault(done.queue, []).append(done.words)

    with open(os.path.join(folder, "script.txt")) as lines:
        for line in lines:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            op, args = fields[0], fields[1:]
            if op == "cpl":
                queues.program_ring(int(args[0], 16), int(args[1], 16), int(args[2]))
            elif op == "weight":
                queues.queues[int(args[0], 16)].weight = int(args[1])
            elif op in ("enable", "disable"):
                queues.queues[int(args[0], 16)].enable = op == "enable"
            elif op == "post":
                queues.commit(int(args[0], 16), Descriptor.from_words([int(w, 16) for w in args[1:]]))
            elif op == "resume":
                queues.resume(int(args[0], 16))
            elif op == "abort":
                for done in queues.abort(int(args[0], 16)):
                    records.setdefault(done.queue, []).append(done.words)
            elif op in ("rd_err", "rd_decerr"):
                bad_reads.add(int(args[0], 16))
            elif op == "wr_err":
                bad_writes.add(int(args[0], 16))
            elif op in ("wait_records", "wait_idle", "perf_end"):
                settle()
    settle()
    return mem, records


def compare(folder, build=DEFAULT_BUILD):
    """differences between a replay and the case's expect.txt, as text lines"""
    mem, records = replay(folder, build)
    problems = []
    with open(os.path.join(folder, "expect.txt")) as lines:
        for line in lines:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "record":
                q, index = int(fields[1], 16), int(fields[2])
                want = [int(w, 16) for w in fields[3:11]]
                masks = [int(m, 16) for m in fields[11:19]]
                got = records.get(q, [])
                if index >= len(got):
                    problems.append("record %x %d missing" % (q, index))
                elif any((g ^ w) & m for g, w, m in zip(got[index], want, masks)):
                    problems.append("record %x %d differs" % (q, index))
            elif fields[0] == "mem":
                addr, data, mask = int(fields[1], 16), bytes(reversed(bytes.fromhex(fields[2]))), \
                    int(fields[3], 16)
                got = mem.read(addr, BEAT)
                if any(mask >> b & 1 and got[b] != data[b] for b in range(BEAT)):
                    problems.append("mem %x differs" % addr)
            elif fields[0] == "records_total":
                q, total = int(fields[1], 16), int(fields[2])
                if len(records.get(q, [])) != total:
                    problems.append("records_total %x: %d" % (q, len(records.get(q, []))))
    return problems


def main():
    parser = argparse.ArgumentParser(description="replay a case through the model")
    parser.add_argument("case")
    parser.add_argument("--all-opcodes", action="store_true")
    args = parser.parse_args()
    problems = compare(args.case, ALL_OPCODES if args.all_opcodes else DEFAULT_BUILD)
    for problem in problems:
        print(problem)
    print("FAIL" if problems else "PASS")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
