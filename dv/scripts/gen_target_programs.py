#!/usr/bin/env python3
"""Writes the large assembly programs of the target tests. Each program is generated from a
fixed seed, so the same program comes out on every run."""
import argparse
import random

HEADER = '#include "sav_test.h"\n\n  .section .text.init\n  .globl _start\n_start:\n'


class Writer:
    """Straight-line RV64GC code with no control transfer, a unique immediate per lui."""

    def __init__(self, rng):
        self.rng = rng
        self.immediate = 1
        self.lines = []

    def emit(self, text):
        self.lines.append("  " + text)

    def straight(self, size):
        """About size bytes of mixed 16-bit and 32-bit instructions; returns the bytes written."""
        written = 0
        while written < size:
            choice = self.rng.random()
            if choice < 0.45 or size - written < 4:
                register = self.rng.choice(["a1", "a2", "a3", "a4", "a5"])
                self.emit(f"c.addi {register}, {self.rng.randint(1, 31)}")
                written += 2
            elif choice < 0.75:
                register = self.rng.choice(["t1", "t2", "t3", "t4", "t5"])
                self.emit(f".insn u 0x37, {register}, {self.immediate}")
                self.immediate = self.immediate % 0xFFFFF + 1
                written += 4
            else:
                register = self.rng.choice(["a6", "a7", "t6"])
                self.emit(f".insn i 0x13, 0, {register}, {register}, {self.rng.randint(-2048, 2047)}")
                written += 4
        return written

    def instructions(self, count):
        """count instructions of the kinds that straight() writes."""
        for _ in range(count):
            choice = self.rng.random()
            if choice < 0.45:
                self.emit(f"c.addi {self.rng.choice(['a1', 'a2', 'a3', 'a4', 'a5'])}, "
                          f"{self.rng.randint(1, 31)}")
            elif choice < 0.75:
                self.emit(f".insn u 0x37, {self.rng.choice(['t1', 't2', 't3', 't4', 't5'])}, "
                          f"{self.immediate}")
                self.immediate = self.immediate % 0xFFFFF + 1
            else:
                register = self.rng.choice(["a6", "a7", "t6"])
                self.emit(f".insn i 0x13, 0, {register}, {register}, {self.rng.randint(-2048, 2047)}")

    def text(self):
        return "\n".join(self.lines) + "\n"


def sequential_loop(rng, args):
    writer = Writer(rng)
    writer.lines.append(HEADER.rstrip("\n"))
    writer.emit(f"li s0, {args.passes}")
    writer.emit("j loop_head")
    writer.lines.append("  .balign 64\n  .globl loop_head\nloop_head:")
    writer.straight(args.kib * 1024 - 8)
    writer.emit("addi s0, s0, -1")
    writer.lines.append("  .globl loop_branch\nloop_branch:")
    writer.emit("bnez s0, loop_head")
    writer.lines.append("  TEST_PASS\n\nTEST_DATA")
    return writer.text()


def straight_once(rng, args):
    writer = Writer(rng)
    writer.lines.append(HEADER.rstrip("\n"))
    writer.straight(args.kib * 1024)
    writer.lines.append("  TEST_PASS\n\nTEST_DATA")
    return writer.text()


# Calls in a shuffled order between big functions, each of which calls a helper in its
# middle, repeated for a number of passes. The footprint is several times the L1-I, so every
# function misses on each visit.
def call_web(rng, args):
    writer = Writer(rng)
    functions = args.kib
    helpers = 32
    writer.lines.append(HEADER.rstrip("\n"))
    writer.emit("la sp, stack_top")
    writer.emit("li s1, 1")
    writer.emit(f"li s2, {args.passes}")
    order = list(range(functions))
    rng.shuffle(order)
    writer.lines.append("  .balign 64\n  .globl loop_head\nloop_head:")
    for index in order:
        writer.emit(f"jal ra, function_{index}")
    writer.emit("addi s2, s2, -1")
    writer.emit("bnez s2, loop_head")
    writer.emit(f"li t0, {args.tail}")
    writer.lines.append("  .globl tail_loop\ntail_loop:")
    writer.emit("addi t0, t0, -1")
    writer.emit("bnez t0, tail_loop")
    writer.lines.append("  TEST_PASS")
    for index in range(functions):
        writer.lines.append(f"\n  .balign 64\nfunction_{index}:")
        writer.emit("addi sp, sp, -16")
        writer.emit("sd ra, 8(sp)")
        writer.straight(rng.randint(300, 420))
        writer.emit("bnez s1, 1f")
        writer.straight(rng.randint(8, 40))
        writer.lines.append("1:")
        writer.straight(rng.randint(100, 200))
        writer.emit(f"jal ra, helper_{rng.randrange(helpers)}")
        writer.straight(rng.randint(300, 420))
        writer.emit("ld ra, 8(sp)")
        writer.emit("addi sp, sp, 16")
        writer.emit("ret")
    for index in range(helpers):
        writer.lines.append(f"\n  .balign 64\nhelper_{index}:")
        writer.straight(rng.randint(60, 120))
        writer.emit("ret")
    writer.lines.append("\nTEST_DATA\n  .section .bss\n  .balign 16\n  .skip 4096\nstack_top:")
    return writer.text()


# Short functions full of direct control transfers, most of them taken: forward conditional
# branches on a register that is never zero, jumps over dead code and calls to leaves.
def branch_web(rng, args):
    writer = Writer(rng)
    functions = args.functions
    leaves = 48
    writer.lines.append(HEADER.rstrip("\n"))
    writer.emit("la sp, stack_top")
    writer.emit("li s1, 1")
    order = list(range(functions))
    rng.shuffle(order)
    for index in order:
        writer.emit(f"call function_{index}" if args.far_calls else f"jal ra, function_{index}")
    writer.lines.append("  TEST_PASS")
    label = 0
    for index in range(functions):
        writer.lines.append(f"\nfunction_{index}:")
        writer.emit("addi sp, sp, -16")
        writer.emit("sd ra, 8(sp)")
        for _ in range(rng.randint(2, 5)):
            writer.straight(rng.randint(4, 60))
            kind = rng.random()
            if kind < 0.3:
                writer.emit(f"bnez s1, skip_{label}")
            elif kind < 0.45:
                writer.emit(f"c.bnez s1, skip_{label}")
            elif kind < 0.6:
                writer.emit(f"c.j skip_{label}")
            elif kind < 0.75:
                writer.emit(f"jal zero, skip_{label}")
            else:
                leaf = rng.randrange(leaves)
                writer.emit(f"call leaf_{leaf}" if args.far_calls else f"jal ra, leaf_{leaf}")
                continue
            writer.straight(rng.randint(2, 24))
            writer.lines.append(f"skip_{label}:")
            label += 1
        writer.emit("ld ra, 8(sp)")
        writer.emit("addi sp, sp, 16")
        writer.emit("ret")
    for index in range(leaves):
        writer.lines.append(f"\nleaf_{index}:")
        writer.straight(rng.randint(4, 40))
        writer.emit("ret")
    writer.lines.append("\nTEST_DATA\n  .section .bss\n  .balign 16\n  .skip 4096\nstack_top:")
    return writer.text()


# A loop of short sequential blocks, each ending in a beq that is not taken, closed by a
# jump back. t0 counts the laps, and the first block's beq leaves the loop on the last one.
# The loop starts a page, so fetch stays on one translation.
def block_loop(rng, args):
    writer = Writer(rng)
    writer.lines.append(HEADER.rstrip("\n"))
    writer.emit(f"li t0, {args.passes}")
    writer.emit("li s2, 1")
    writer.emit("j loop_head")
    writer.lines.append("  .balign 4096\n  .globl loop_head\nloop_head:")
    for index in range(args.blocks):
        body = 2 * rng.randint(args.body_min // 2, args.body_max // 2)
        if index == 0:
            writer.emit("c.addi t0, -1")
            writer.straight(body - 2)
            writer.emit("beq t0, zero, loop_exit")
        else:
            writer.straight(body)
            writer.emit("beq s2, zero, loop_exit")
    writer.lines.append("  .globl loop_branch\nloop_branch:")
    writer.emit("c.j loop_head")
    writer.lines.append("loop_exit:\n  TEST_PASS\n\nTEST_DATA")
    return writer.text()


# Blocks 1 KiB apart, each a few instructions and a jump to the next, the last one back to
# the first. The lines map onto 16 sets of the L1-I, so every lap misses on every block.
# The last block counts laps without a branch: its store goes to a scratch word until the
# count reaches zero, and then to tohost, which ends the reference stream.
def jump_chain(rng, args):
    writer = Writer(rng)
    writer.lines.append(HEADER.rstrip("\n"))
    writer.emit(f"li s0, {args.passes}")
    writer.emit("la s4, chain_scratch")
    writer.emit("la s3, tohost")
    writer.emit("sub s3, s3, s4")
    writer.emit("li s5, 1")
    writer.emit("j chain_0")
    for index in range(args.blocks):
        writer.lines.append(f"\n  .balign 1024\n  .globl chain_{index}\nchain_{index}:")
        if index + 1 < args.blocks:
            writer.instructions(rng.randint(2, 6))
            writer.emit(f"jal zero, chain_{index + 1}")
            continue
        writer.emit("addi s0, s0, -1")
        writer.emit("seqz t0, s0")
        writer.emit("neg t0, t0")
        writer.emit("and t0, t0, s3")
        writer.emit("add t0, t0, s4")
        writer.emit("sd s5, 0(t0)")
        writer.emit("jal zero, chain_0")
    writer.lines.append("\nTEST_DATA\n  .section .bss\n  .balign 8\nchain_scratch:\n  .skip 8")
    return writer.text()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["loop", "once", "calls", "branches", "blocks",
                                         "chain"])
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kib", type=int, default=256)
    parser.add_argument("--passes", type=int, default=4)
    parser.add_argument("--tail", type=int, default=3000)
    parser.add_argument("--functions", type=int, default=400)
    parser.add_argument("--blocks", type=int, default=80)
    parser.add_argument("--body-min", type=int, default=2,
                        help="bytes before the branch of a block, at least")
    parser.add_argument("--body-max", type=int, default=12)
    parser.add_argument("--far-calls", action="store_true",
                        help="calls as auipc and jalr pairs, as the linker leaves them unrelaxed")
    parser.add_argument("--no-relax", action="store_true", help="write .option norelax")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    builders = {"loop": sequential_loop, "once": straight_once, "calls": call_web,
                "branches": branch_web, "blocks": block_loop, "chain": jump_chain}
    text = builders[args.kind](rng, args)
    if args.no_relax:
        text = text.replace("_start:\n", "_start:\n  .option norelax\n", 1)
    with open(args.output, "w") as out:
        out.write(text)


if __name__ == "__main__":
    main()
