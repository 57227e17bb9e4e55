#!/usr/bin/env python3
"""Spike log (-l --log-commits) to retirement trace."""

import argparse
import re
import sys

EXEC_RE = re.compile(r"^core\s+(\d+): 0x([0-9a-f]{16}) \(0x([0-9a-f]{4,8})\)\s")
COMMIT_RE = re.compile(r"^core\s+(\d+): (\d) 0x([0-9a-f]{16}) \(0x([0-9a-f]{4,8})\)")
TRAP_RE = re.compile(r"^core\s+(\d+): exception \S+, epc 0x([0-9a-f]{16})$")
STORE_RE = re.compile(r"mem 0x([0-9a-f]+) 0x([0-9a-f]+)")
IGNORED_RE = re.compile(r"^core\s+\d+: (>>>>  \S+|\s+tval 0x[0-9a-f]{16})$")


def fail(message):
    sys.stderr.write(f"commit_trace: {message}\n")
    sys.exit(1)


def is_branch(insn):
    if insn & 3 == 3:
        return insn & 0x7F == 0x63
    # c.beqz and c.bnez
    return insn & 3 == 1 and (insn >> 13) & 7 in (6, 7)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("trace")
    parser.add_argument("--base", type=lambda text: int(text, 0), default=0x80000000)
    parser.add_argument("--min", type=int, default=2000)
    parser.add_argument("--max", type=int, default=30000)
    parser.add_argument("--min-branches", type=int, default=0)
    parser.add_argument("--min-page-straddles", type=int, default=0)
    parser.add_argument("--stores", help="also write the committed stores: index, address, bytes, data")
    args = parser.parse_args()

    entries = []
    stores = []
    pending = None
    started = False
    finished = False

    with open(args.log) as log:
        for number, raw in enumerate(log, 1):
            line = raw.rstrip("\n")
            match = EXEC_RE.match(line)
            if match:
                pending = (int(match.group(2), 16), int(match.group(3), 16))
                continue
            match = COMMIT_RE.match(line)
            if match:
                pc = int(match.group(3), 16)
                insn = int(match.group(4), 16)
                # the exit spin loop ends the trace after its first pass
                if started and entries and entries[-1][0] == pc:
                    finished = True
                    break
                if pending is None or pending[0] != pc:
                    fail(f"line {number}: commit without a matching execute line")
                pending = None
                if started or pc == args.base:
                    for address, data in STORE_RE.findall(line):
                        stores.append((len(entries), int(address, 16), (len(data)) // 2, int(data, 16)))
            else:
                # a trapping instruction is kept, because the front end delivers it
                match = TRAP_RE.match(line)
                if match:
                    pc = int(match.group(2), 16)
                    if pending is None or pending[0] != pc:
                        fail(f"line {number}: trap at 0x{pc:x} without a matching execute line")
                    insn = pending[1]
                    pending = None
                elif IGNORED_RE.match(line):
                    continue
                else:
                    fail(f"line {number}: cannot parse: {line!r}")

            # boot rom
            if not started:
                if pc != args.base:
                    continue
                started = True
            entries.append((pc, insn))

    if not started:
        fail(f"no instruction at 0x{args.base:x}")
    if not finished:
        fail("log ends before the exit spin loop")
    if not args.min <= len(entries) <= args.max:
        fail(f"{len(entries)} instructions, expected {args.min} to {args.max}")

    branches = sum(1 for _, insn in entries if is_branch(insn))
    if branches < args.min_branches:
        fail(f"{branches} conditional branches, expected at least {args.min_branches}")

    # 32-bit instructions whose second parcel lies in the next page
    straddles = sum(1 for pc, insn in entries if insn & 3 == 3 and pc & 0xFFF == 0xFFE)
    if straddles < args.min_page_straddles:
        fail(f"{straddles} instructions across a page end, expected at least {args.min_page_straddles}")

    with open(args.trace, "w") as trace:
        for pc, insn in entries:
            width = 32 if insn & 3 == 3 else 16
            trace.write(f"{pc:016x} {insn & ((1 << width) - 1):08x}\n")
    if args.stores:
        with open(args.stores, "w") as out:
            for index, address, size, data in stores:
                out.write(f"{index} {address:016x} {size} {data:0{2 * size}x}\n")
    print(f"commit_trace: {args.trace}: {len(entries)} instructions, {branches} conditional branches")


if __name__ == "__main__":
    main()
