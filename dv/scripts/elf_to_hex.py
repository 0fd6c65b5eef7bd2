#!/usr/bin/env python3
"""Loadable bytes of a little-endian ELF64 file as lines of VA and 64-bit word, in hex; the
part of a segment past its file size is zero."""
import argparse
import struct
import sys

PT_LOAD = 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("output")
    args = parser.parse_args()

    with open(args.elf, "rb") as handle:
        image = handle.read()
    if image[:4] != b"\x7fELF" or image[4] != 2 or image[5] != 1:
        sys.exit(f"{args.elf}: not a little-endian ELF64 file")
    phoff = struct.unpack_from("<Q", image, 0x20)[0]
    phentsize, phnum = struct.unpack_from("<HH", image, 0x36)

    memory = {}
    for index in range(phnum):
        entry = phoff + index * phentsize
        kind, _, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from("<IIQQQQQQ", image, entry)
        if kind != PT_LOAD or memsz == 0:
            continue
        data = image[offset:offset + filesz] + bytes(memsz - filesz)
        for position, byte in enumerate(data):
            memory[vaddr + position] = byte

    words = sorted({address & ~7 for address in memory})
    with open(args.output, "w") as out:
        for word in words:
            value = 0
            for byte in range(8):
                value |= memory.get(word + byte, 0) << (8 * byte)
            out.write(f"{word:x} {value:016x}\n")


if __name__ == "__main__":
    main()
