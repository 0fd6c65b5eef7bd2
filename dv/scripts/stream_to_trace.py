#!/usr/bin/env python3
"""Conditional branches of an instruction stream (dv/scripts/commit_to_stream.py) as a branch
trace: a first line with the instruction count, then pc and outcome of each branch in order."""
import argparse


def conditional(bits, length):
    if length == 4:
        return bits & 0x7F == 0x63
    return bits & 3 == 1 and (bits >> 13) & 7 in (6, 7)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stream")
    parser.add_argument("trace")
    args = parser.parse_args()

    instructions = []
    with open(args.stream) as stream:
        for line in stream:
            fields = line.split()
            instructions.append((int(fields[0], 16), int(fields[1], 16), int(fields[2], 16)))

    lines = [f"instructions {len(instructions)}"]
    for (pc, bits, length), (next_pc, _, _) in zip(instructions, instructions[1:]):
        if conditional(bits, length):
            lines.append(f"{pc:x} {int(next_pc != pc + length)}")
    with open(args.trace, "w") as trace:
        trace.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
