#!/usr/bin/env python3
"""Parcel lists and loop plans of the block-shape programs, for loop_plan.py."""

import argparse
import sys

PROG_BASE = 0x8000_0000


def bits(value, high, low):
    return value >> low & (1 << high - low + 1) - 1


def c_addi(rd, imm):
    return 0x0001 | bits(imm, 5, 5) << 12 | rd << 7 | bits(imm, 4, 0) << 2


def reach(offset, limit):
    if not -limit <= offset < limit or offset & 1:
        sys.exit(f"offset {offset} out of reach")
    return offset


def c_j(offset):
    reach(offset, 2048)
    return (0xA001 | bits(offset, 11, 11) << 12 | bits(offset, 4, 4) << 11
            | bits(offset, 9, 8) << 9 | bits(offset, 10, 10) << 8 | bits(offset, 6, 6) << 7
            | bits(offset, 7, 7) << 6 | bits(offset, 3, 1) << 3 | bits(offset, 5, 5) << 2)


def c_bnez(offset):
    reach(offset, 256)
    return (0xE001 | bits(offset, 8, 8) << 12 | bits(offset, 4, 3) << 10 | 7 << 7
            | bits(offset, 7, 6) << 5 | bits(offset, 2, 1) << 3 | bits(offset, 5, 5) << 2)


def addi(rd, imm):
    return bits(imm, 11, 0) << 20 | rd << 15 | rd << 7 | 0x13


def jal(offset):
    reach(offset, 1 << 20)
    return (bits(offset, 20, 20) << 31 | bits(offset, 10, 1) << 21 | bits(offset, 11, 11) << 20
            | bits(offset, 19, 12) << 12 | 0x6F)


def bne(offset):
    reach(offset, 4096)
    return (bits(offset, 12, 12) << 31 | bits(offset, 10, 5) << 25 | 9 << 20 | 8 << 15
            | 1 << 12 | bits(offset, 4, 1) << 8 | bits(offset, 11, 11) << 7 | 0x63)


class Program:
    """Instructions placed by address, with labels resolved when the parcels are written."""

    def __init__(self):
        self.code = {}
        self.labels = {}
        self.plan = []
        self.pc = PROG_BASE
        self.fill = 0

    def at(self, address):
        self.pc = address

    def label(self, name):
        self.labels[name] = self.pc

    def emit(self, size, make):
        for parcel in range(self.pc, self.pc + size, 2):
            if parcel in self.code or any(parcel - 2 == start and entry[0] == 4
                                          for start, entry in self.code.items()):
                sys.exit(f"code overlaps at {parcel:x}")
        self.code[self.pc] = (size, make)
        self.pc += size

    def filler(self, wide=False):
        self.fill += 1
        rd = (10, 11, 12, 13, 14, 15, 28, 29, 30, 31)[self.fill % 10]
        imm = self.fill % 31 + 1
        if wide:
            self.emit(4, lambda pc: addi(rd, imm))
        else:
            self.emit(2, lambda pc: c_addi(rd, imm))

    def jump(self, name, wide=False):
        if wide:
            self.emit(4, lambda pc: jal(self.labels[name] - pc))
        else:
            self.emit(2, lambda pc: c_j(self.labels[name] - pc))

    def branch(self, name, wide=False):
        if wide:
            self.emit(4, lambda pc: bne(self.labels[name] - pc))
        else:
            self.emit(2, lambda pc: c_bnez(self.labels[name] - pc))

    def loop(self, head, trips):
        self.plan.append(("loop", head, self.pc, trips))

    def forward(self, pattern):
        self.plan.append(("branch", self.pc, pattern))

    def write(self, path, title):
        end = max(start + entry[0] for start, entry in self.code.items())
        parcels = [0x0001] * ((end - PROG_BASE) // 2)
        for start, (size, make) in self.code.items():
            word = make(start)
            parcels[(start - PROG_BASE) // 2] = word & 0xFFFF
            if size == 4:
                parcels[(start - PROG_BASE) // 2 + 1] = word >> 16
        with open(path, "w") as out:
            out.write(f"# {title}\n")
            for row in range(0, len(parcels), 16):
                words = " ".join(f"{p:04x}" for p in parcels[row:row + 16])
                out.write(f"{PROG_BASE + 2 * row:08x}: {words}\n")
            out.write("\n")
            for item in self.plan:
                if item[0] == "loop":
                    head = self.labels[item[1]] if isinstance(item[1], str) else item[1]
                    counts = " ".join(str(t) for t in item[3])
                    out.write(f"loop {head:08x} {item[2]:08x} {counts}\n")
                else:
                    out.write(f"branch {item[1]:08x} {item[2]}\n")


def window_of(address, size):
    return address & ~(size - 1)


def lanes(sizes, inner_blocks, inner_trips, outer_blocks, title):
    """An outer loop around an inner loop, every block of its own window and ended by a taken
    transfer, or by a back edge at the window's last parcel that falls into the next window."""
    if outer_blocks < 2:
        sys.exit("the block after the inner exit starts a window and cannot be the outer back edge")
    program = Program()
    count = 1 + inner_blocks + outer_blocks
    size = [sizes[k % len(sizes)] for k in range(count)]
    starts = [(3 * k + 1) % (9 - size[k]) for k in range(count)]
    names = [f"k{k}" for k in range(count)]

    # the first block sits at the program start, whose window is the reset window
    program.at(PROG_BASE)
    program.label(names[0])
    for _ in range(size[0] - 1):
        program.filler()
    program.jump(names[1])
    program.at(PROG_BASE + 16)
    for k in range(1, count):
        base = window_of(program.pc + 15, 16)
        last_inner = k == inner_blocks
        last_outer = k == count - 1
        if last_inner or last_outer:
            start = 8 - size[k]
        elif k == inner_blocks + 1:
            start = 0
        else:
            start = starts[k]
        program.at(base + 2 * start)
        program.label(names[k])
        for _ in range(size[k] - 1):
            program.filler()
        if last_inner:
            program.loop(names[1], inner_trips)
            program.branch(names[1])
        elif last_outer:
            program.loop(names[0], [1000])
            program.branch(names[0])
        else:
            program.jump(names[k + 1])
    return program, title


def entries(window, parcels, straddle_windows, title):
    """One window entered at each parcel in parcels, chosen in turn by a chain of forward
    branches; from window on, straddle_windows windows end with a 32-bit addi across their end,
    and the last window ends with a c.j back to the chain at parcel 15."""
    program = Program()
    chain = PROG_BASE + 0x300
    program.at(PROG_BASE)
    program.jump(f"e{parcels[0]}", wide=True)

    count = len(parcels)
    program.at(chain)
    program.label("chain")
    for k in range(count - 1):
        pattern = "n" * (count - 1) + "t" if k == 0 else "t" + "n" * (count - 1 - k)
        program.forward(pattern)
        program.branch(f"e{parcels[k]}", wide=True)
    program.jump(f"e{parcels[-1]}", wide=True)

    for w in range(straddle_windows + 1):
        base = window + 32 * w
        program.at(base if w == 0 else base + 2)
        while program.pc < base + 30:
            if w == 0:
                program.label(f"e{(program.pc - base) // 2}")
            program.filler()
        if w == 0:
            program.label("e15")
        if w < straddle_windows:
            program.filler(wide=True)
        else:
            program.jump("chain")
    return program, title


def set_ring(windows, ends, stride, title):
    """Windows stride bytes apart, each entered at parcel 0 and left by a jal that ends at the
    parcel before the one in ends, in a ring; the second and third are run again by a back edge
    in the third window (0, 1 or 2 times in turn)."""
    program = Program()
    program.at(PROG_BASE)
    program.jump("w0", wide=True)
    base = PROG_BASE + 0x1000
    for w in range(windows):
        start = base + stride * w
        program.at(start)
        program.label(f"w{w}")
        end = ends[w % len(ends)]
        while program.pc < start + 2 * (end - 2):
            if w == 2 and program.pc == start + 2 * (end - 4):
                program.loop("w1", [0, 1, 2])
                program.branch("w1", wide=True)
                continue
            program.filler()
        program.jump(f"w{(w + 1) % windows}", wide=True)
    return program, title


def shapes(windows, patterns, stride, title):
    """Windows stride bytes apart in a ring, each entered at parcel 0, whose forward bne at
    parcel 6 leaves for a jal in the window after it by the letters of its pattern, so the block
    at parcel 0 ends at parcel 7 (seven micro-ops) or at the jal at parcel 14 (fourteen)."""
    program = Program()
    program.at(PROG_BASE)
    program.jump("w0", wide=True)
    base = PROG_BASE + 0x1000
    for w in range(windows):
        start = base + stride * w
        following = f"w{(w + 1) % windows}"
        program.at(start)
        program.label(f"w{w}")
        for _ in range(6):
            program.filler()
        program.forward(patterns[w % len(patterns)])
        program.branch(f"x{w}", wide=True)
        for _ in range(6):
            program.filler()
        program.jump(following, wide=True)
        program.at(start + 32)
        program.label(f"x{w}")
        program.jump(following, wide=True)
    return program, title


PROGRAMS = {}
for uops in range(1, 9):
    PROGRAMS[f"lb_lanes_{uops}"] = lambda uops=uops: lanes(
        [uops], 4 if uops <= 4 else 3, [6], 2,
        f"every block of {uops} micro-op(s), an inner loop of 6 trips in an outer loop")
PROGRAMS["lb_lanes_mix"] = lambda: lanes(
    [1, 3, 2, 4, 1, 1, 2, 5, 3, 8, 7, 6], 6, [4], 5,
    "blocks of 1 to 8 micro-ops in an inner loop of 4 trips and its outer loop")
for uops in (1, 2, 3):
    PROGRAMS[f"lb_lanes_vary_{uops}"] = lambda uops=uops: lanes(
        [uops], 2, [2, 3, 4, 5], 2,
        f"blocks of {uops} micro-op(s), an inner trip count of 2 to 5 in turn, outer pass of "
        f"at most 15 blocks")
PROGRAMS["lb_lanes_vary_pairs"] = lambda: lanes(
    [1, 2, 1, 3, 2], 3, [3, 3, 5, 2, 4, 4], 2,
    "blocks of 1 to 3 micro-ops, an inner trip count that changes every one or two passes")
PROGRAMS["uc_pairs_entries"] = lambda: entries(
    PROG_BASE + 0x400, list(range(0, 16, 2)), 0,
    "one window entered at every parcel pair, left by a c.j at parcel 15")
PROGRAMS["uc_every_entry"] = lambda: entries(
    PROG_BASE + 0x400, list(range(16)), 0,
    "one window entered at every parcel, left by a c.j at parcel 15")
PROGRAMS["uc_short_entries"] = lambda: entries(
    PROG_BASE + 0x400, [8, 9, 10, 11, 12, 13], 0,
    "one window entered at six parcels of its second half, six lines of at most 8 micro-ops")
PROGRAMS["uc_straddle_entries"] = lambda: entries(
    PROG_BASE + 0x400, [0, 3, 6, 9, 12, 14, 15], 3,
    "three windows that end with a 32-bit addi across their end, the first entered at seven "
    "parcels")
PROGRAMS["uc_set_ring"] = lambda: set_ring(
    8, [16, 8, 12, 4, 9, 16, 2, 14], 0x400,
    "eight windows of one micro-op cache set, blocks of 2 to 16 micro-ops")
PROGRAMS["uc_shapes_fit"] = lambda: shapes(
    3, ["tn", "ttn", "tnn"], 0x400,
    "three blocks of one set that end at parcel 7 or 14 in turn, six ways when all are long")
PROGRAMS["uc_shapes_ring"] = lambda: shapes(
    5, ["tn", "ttn", "tnn", "nnt", "tntnn"], 0x400,
    "five blocks of one set that end at parcel 7 or 14 in turn, ten ways when all are long")
PROGRAMS["uc_set_fit"] = lambda: set_ring(
    3, [16, 14, 12], 0x400, "three two-way blocks of one micro-op cache set")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("name", choices=sorted(PROGRAMS))
    parser.add_argument("out")
    args = parser.parse_args()
    program, title = PROGRAMS[args.name]()
    program.write(args.out, title)


if __name__ == "__main__":
    main()
