#!/usr/bin/env python3
"""Trace and memory image of a parcel list and its loop plan."""

import argparse
import sys

PROG_BASE = 0x8000_0000


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def bit(value, position):
    return value >> position & 1


def transfer(insn):
    """Kind ('branch', 'jump', 'other', None) and offset of an instruction."""
    if insn & 3 == 3:
        opcode = insn & 0x7F
        if opcode == 0x63:
            offset = (bit(insn, 31) << 12 | bit(insn, 7) << 11 | (insn >> 25 & 0x3F) << 5
                      | (insn >> 8 & 0xF) << 1)
            return "branch", signed(offset, 13)
        if opcode == 0x6F:
            if insn >> 7 & 0x1F:
                return "other", 0
            offset = (bit(insn, 31) << 20 | (insn >> 12 & 0xFF) << 12 | bit(insn, 20) << 11
                      | (insn >> 21 & 0x3FF) << 1)
            return "jump", signed(offset, 21)
        return ("other", 0) if opcode == 0x67 else (None, 0)
    quadrant = insn & 3
    funct3 = insn >> 13 & 7
    if quadrant == 1 and funct3 == 5:
        offset = (bit(insn, 12) << 11 | bit(insn, 11) << 4 | (insn >> 9 & 3) << 8
                  | bit(insn, 8) << 10 | bit(insn, 7) << 6 | bit(insn, 6) << 7
                  | (insn >> 3 & 7) << 1 | bit(insn, 2) << 5)
        return "jump", signed(offset, 12)
    if quadrant == 1 and funct3 in (6, 7):
        offset = (bit(insn, 12) << 8 | (insn >> 10 & 3) << 3 | (insn >> 5 & 3) << 6
                  | (insn >> 3 & 3) << 1 | bit(insn, 2) << 5)
        return "branch", signed(offset, 9)
    if quadrant == 2 and funct3 == 4 and insn >> 2 & 0x1F == 0 and insn >> 7 & 0x1F:
        return "other", 0
    return None, 0


# "loop HEAD EDGE N [N ...]": the branch at EDGE back to HEAD is taken N times at an entry and
# then not, and several counts are used in turn, one an entry, across the rounds of the program.
# "branch AT PATTERN": the forward branch at AT is taken (t) or not (n) by the letters of PATTERN
# in turn, one a time it is reached, across the rounds.
def read_plan(path):
    parcels = []
    loops = {}
    branches = {}
    for number, line in enumerate(open(path), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path}:{number}"
        if words[0] == "loop":
            if len(words) < 4:
                sys.exit(f"{where}: loop HEAD EDGE N [N ...] expected")
            head, edge = int(words[1], 16), int(words[2], 16)
            loops[edge] = {"head": head, "trips": [int(w) for w in words[3:]], "entry": 0,
                           "taken": 0}
        elif words[0] == "branch":
            if len(words) != 3 or set(words[2]) - set("tn"):
                sys.exit(f"{where}: branch AT PATTERN of t and n expected")
            branches[int(words[1], 16)] = {"pattern": words[2], "count": 0}
        elif words[0].endswith(":"):
            if int(words[0][:-1], 16) != PROG_BASE + 2 * len(parcels):
                sys.exit(f"{where}: parcels must follow on from 0x{PROG_BASE:x} without a gap")
            parcels += [int(w, 16) for w in words[1:]]
        else:
            sys.exit(f"{where}: neither parcels, a loop nor a branch")
    if set(loops) & set(branches):
        sys.exit(f"{path}: a branch is planned both as a loop and as a forward branch")
    return parcels, loops, branches


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("plan")
    parser.add_argument("out", help="output path without .mem and .trace")
    parser.add_argument("--count", type=int, default=5500)
    args = parser.parse_args()
    parcels, loops, branches = read_plan(args.plan)

    code = {}
    k = 0
    while k < len(parcels):
        pc = PROG_BASE + 2 * k
        if parcels[k] & 3 == 3:
            if k + 1 == len(parcels):
                sys.exit(f"{args.plan}: the 32-bit instruction at {pc:x} has no second parcel")
            code[pc] = parcels[k + 1] << 16 | parcels[k]
            k += 2
        else:
            code[pc] = parcels[k]
            k += 1
    for edge, loop in loops.items():
        kind, offset = transfer(code.get(edge, 0))
        if kind != "branch" or edge + offset != loop["head"]:
            sys.exit(f"{args.plan}: no conditional branch to {loop['head']:x} at {edge:x}")
    for at in branches:
        kind, offset = transfer(code.get(at, 0))
        if kind != "branch" or offset <= 0:
            sys.exit(f"{args.plan}: no forward conditional branch at {at:x}")

    # The walk is cut after the first taken transfer at or past the count, as the testbench cuts
    # its own nested-loop programs, so that no block is committed short of its transfer.
    trace = []
    taken_at = []
    pc = PROG_BASE
    while True:
        if pc not in code:
            sys.exit(f"{args.plan}: the path reaches {pc:x}, where no instruction starts")
        insn = code[pc]
        size = 4 if insn & 3 == 3 else 2
        kind, offset = transfer(insn)
        next_pc = pc + size
        if kind == "other":
            sys.exit(f"{args.plan}: indirect jump or call at {pc:x}")
        if kind == "jump":
            next_pc = pc + offset
        elif kind == "branch" and pc in branches:
            branch = branches[pc]
            if branch["pattern"][branch["count"] % len(branch["pattern"])] == "t":
                next_pc = pc + offset
            branch["count"] += 1
        elif kind == "branch":
            if pc not in loops:
                sys.exit(f"{args.plan}: the branch at {pc:x} has neither a loop nor a branch line")
            loop = loops[pc]
            if loop["taken"] < loop["trips"][loop["entry"] % len(loop["trips"])]:
                loop["taken"] += 1
                next_pc = pc + offset
            else:
                loop["taken"] = 0
                loop["entry"] += 1
        trace.append((pc, insn))
        taken_at.append(next_pc != pc + size)
        if len(trace) >= args.count and taken_at[-1]:
            break
        pc = next_pc

    with open(args.out + ".trace", "w") as out:
        for pc, insn in trace:
            out.write(f"{pc:016x} {insn:08x}\n")
    data = b"".join(p.to_bytes(2, "little") for p in parcels)
    data += bytes(-len(data) % 16)
    with open(args.out + ".mem", "w") as out:
        for at in range(0, len(data), 16):
            out.write(data[at:at + 16][::-1].hex() + "\n")
    print(f"{args.out}: {len(trace)} instructions from {len(parcels)} parcels")


if __name__ == "__main__":
    main()
