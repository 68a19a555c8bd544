#!/usr/bin/env python3
"""Check a committed-path trace against its program image."""

import re
import subprocess
import sys

CONDITIONAL = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "c.beqz", "c.bnez"}
DIRECT_JUMP = {"jal", "c.j"}
INDIRECT_JUMP = {"jalr", "c.jr", "c.jalr"}
LINK = {"ra", "t0"}
C_NOP = 0x0001
LINE = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s*(.*)$")


def disassemble(objdump, elf):
    """Map every instruction start to (size, encoding, mnemonic, operands)."""
    text = subprocess.run([objdump, "-d", "-M", "no-aliases", elf],
                          check=True, capture_output=True, text=True).stdout
    code = {}
    for line in text.splitlines():
        match = LINE.match(line)
        if match:
            address, encoding, mnemonic, operands = match.groups()
            code[int(address, 16)] = (len(encoding) // 2, int(encoding, 16),
                                      mnemonic, operands.split("#")[0].strip())
    header = subprocess.run([objdump, "-f", elf],
                            check=True, capture_output=True, text=True).stdout
    entry = int(re.search(r"start address (0x[0-9a-f]+)", header).group(1), 16)
    return code, entry


def target_of(operands):
    return int(operands.split("<")[0].split(",")[-1].strip(), 16)


def link_effect(mnemonic, operands):
    """Return (pops, pushes) from the RISC-V link-register hints."""
    registers = re.split(r"[,()]", operands)
    if mnemonic == "c.j":
        return False, False
    if mnemonic == "jal":
        return False, registers[0] in LINK
    if mnemonic == "c.jr":
        return registers[0] in LINK, False
    if mnemonic == "c.jalr":
        return False, True
    rd, rs1 = registers[0], registers[2]
    if rd in LINK and rs1 in LINK:
        return rd != rs1, True
    return rs1 in LINK, rd in LINK


def main():
    objdump, elf, trace, image, base_file = sys.argv[1:6]
    code, entry = disassemble(objdump, elf)
    with open(image, "rb") as handle:
        data = handle.read()
    with open(base_file) as handle:
        base = int(handle.read().strip(), 16)
    with open(trace) as handle:
        pcs = [int(line, 16) for line in handle]

    errors = []
    stack = []
    taken = 0

    def fail(index, message):
        errors.append(f"{trace}:{index + 1}: pc {pcs[index]:x}: {message}")

    # Check the start and the final exit call
    if not pcs or pcs[0] != entry:
        errors.append(f"{trace}: does not start at the entry {entry:x}")
    elif code.get(pcs[-1], (0, 0, ""))[2] != "ecall":
        errors.append(f"{trace}: last instruction is not the exit ecall")

    # Walk the path one instruction at a time
    for index, pc in enumerate(pcs):
        if pc not in code:
            fail(index, "not an instruction start")
            break
        size, encoding, mnemonic, operands = code[pc]
        offset = pc - base
        if offset < 0 or int.from_bytes(data[offset:offset + size], "little") != encoding:
            fail(index, "image bytes differ from the ELF")

        # Accept an undecoded parcel only as the c.nop that alignment leaves in norvc code
        if mnemonic.startswith(".") and encoding != C_NOP:
            fail(index, f"executes undecoded {mnemonic} {operands}")
        if index + 1 == len(pcs):
            break
        following = pcs[index + 1]
        fall_through = pc + size
        if mnemonic in CONDITIONAL:
            allowed = {fall_through, target_of(operands)}
        elif mnemonic in DIRECT_JUMP:
            allowed = {target_of(operands)}
        elif mnemonic in INDIRECT_JUMP:
            allowed = {following}
        else:
            allowed = {fall_through}
        if following not in allowed:
            fail(index, f"{mnemonic} {operands} followed by {following:x}")
        if following != fall_through:
            taken += 1

        # Check returns against the calls
        if mnemonic in DIRECT_JUMP or mnemonic in INDIRECT_JUMP:
            pops, pushes = link_effect(mnemonic, operands)
            if pops and (not stack or stack.pop() != following):
                fail(index, f"return to {following:x} matches no call")
            if pushes:
                stack.append(fall_through)
        if len(errors) >= 10:
            break

    for error in errors:
        print(error)
    status = "FAILED" if errors else "ok"
    print(f"check_trace: {trace}: {len(pcs)} instructions, {taken} taken, {status}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
