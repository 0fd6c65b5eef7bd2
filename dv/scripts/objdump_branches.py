#!/usr/bin/env python3
"""Control transfers listed by `objdump -d -M no-aliases`, one line each: line address, pc,
br_type_e code, 1 for a 16-bit instruction, direct target (0 if indirect) and bits, in hex."""
import argparse
import re
import sys

INSN = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s*(.*)$")
BR_COND, BR_JUMP, BR_CALL, BR_IND, BR_IND_CALL, BR_RET, BR_RET_CALL = 1, 2, 3, 4, 5, 6, 7
CONDITIONAL = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "c.beqz", "c.bnez"}
LINKS = {"ra", "t0", "x1", "x5"}


def indirect_type(rd, rs1):
    rd_link = rd in LINKS
    rs1_link = rs1 in LINKS
    if not rd_link and not rs1_link:
        return BR_IND
    if not rd_link:
        return BR_RET
    if not rs1_link or rd == rs1:
        return BR_IND_CALL
    return BR_RET_CALL


def classify(mnemonic, operands):
    fields = [field.strip() for field in operands.split("#")[0].split(",")]
    if mnemonic in CONDITIONAL:
        return BR_COND, int(fields[-1].split()[0], 16)
    if mnemonic == "c.j":
        return BR_JUMP, int(fields[0].split()[0], 16)
    if mnemonic == "c.jal":
        return BR_CALL, int(fields[0].split()[0], 16)
    if mnemonic == "jal":
        target = int(fields[1].split()[0], 16)
        return (BR_CALL if fields[0] in LINKS else BR_JUMP), target
    if mnemonic == "jalr":
        rd = fields[0]
        rs1 = re.search(r"\((\w+)\)", fields[1]).group(1)
        return indirect_type(rd, rs1), 0
    if mnemonic == "c.jr":
        return indirect_type("zero", fields[0]), 0
    if mnemonic == "c.jalr":
        return indirect_type("ra", fields[0]), 0
    return None, 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("disassembly")
    parser.add_argument("output")
    args = parser.parse_args()

    rows = []
    with open(args.disassembly) as text:
        for line in text:
            match = INSN.match(line)
            if not match:
                continue
            pc = int(match.group(1), 16)
            compressed = 1 if len(match.group(2)) == 4 else 0
            branch_type, target = classify(match.group(3), match.group(4))
            if branch_type is not None:
                rows.append(f"{pc & ~63:x} {pc:x} {branch_type:x} {compressed:x} {target:x} {match.group(2)}")
    if not rows:
        sys.exit(f"{args.disassembly}: no control transfer found")
    with open(args.output, "w") as out:
        out.write("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
