#!/usr/bin/env python3
"""Expected instruction stream from a Spike commit log, one line per committed instruction:
pc, bits, length, store address, store size (0 for none) and store data, in hex. The boot ROM
is skipped and the stream ends with the store to tohost."""
import argparse
import re
import sys

COMMIT = re.compile(r"core\s+\d+:\s+\d\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
STORE = re.compile(r"mem\s+0x([0-9a-f]+)\s+0x([0-9a-f]+)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("output")
    parser.add_argument("--tohost", required=True, help="address of tohost, hex")
    parser.add_argument("--base", default="80000000", help="lowest program address, hex")
    args = parser.parse_args()
    tohost = int(args.tohost, 16)
    base = int(args.base, 16)

    lines = []
    ended = False
    with open(args.log) as log:
        for text in log:
            match = COMMIT.search(text)
            if not match:
                continue
            pc = int(match.group(1), 16)
            if pc < base:
                continue
            bits_text = match.group(2)
            bits = int(bits_text, 16)
            length = 2 if (bits & 3) != 3 else 4
            store_addr, store_size, store_data = 0, 0, 0
            for store in STORE.finditer(match.group(3)):
                store_addr = int(store.group(1), 16)
                store_size = len(store.group(2)) // 2
                store_data = int(store.group(2), 16)
            lines.append(f"{pc:x} {bits:x} {length:x} {store_addr:x} {store_size:x} {store_data:x}")
            if store_size and store_addr == tohost:
                ended = True
                break

    if not ended:
        sys.exit(f"{args.log}: no store to tohost at {tohost:#x}")
    with open(args.output, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
