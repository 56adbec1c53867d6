#!/usr/bin/env python3
"""Write the memory stream of a trace program from its qemu-riscv64 instruction log."""

import argparse
import os
import re
import shutil
import struct
import subprocess
import sys

QEMU = "qemu-riscv64"
# One instruction per block and no chaining, so that the register state is logged
# before every executed instruction.
QEMU_OPTIONS = ["-one-insn-per-tb", "-d", "in_asm,cpu,nochain"]
MASK64 = (1 << 64) - 1
REGION_LIMIT = 1 << 24  # the testbench offsets each thread by a multiple of this

PT_LOAD = 1
PF_X = 1
PF_W = 2

LOADS = {0: ("lb", 1, True), 1: ("lh", 2, True), 2: ("lw", 4, True), 3: ("ld", 8, False),
         4: ("lbu", 1, False), 5: ("lhu", 2, False), 6: ("lwu", 4, False)}
STORES = {0: ("sb", 1), 1: ("sh", 2), 2: ("sw", 4), 3: ("sd", 8)}

INSN_RE = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]{4}|[0-9a-f]{8})\s+(\S+)")
PC_RE = re.compile(r"^ pc\s+([0-9a-f]{16})$")
REG_RE = re.compile(r"^ x\d+/\w+\s+[0-9a-f]{16}(\s+x\d+/\w+\s+[0-9a-f]{16})*$")


class StreamError(Exception):
    pass


def bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Access:
    """One decoded memory instruction."""

    def __init__(self, name, store, size, sign, base, imm, data_reg, other=False):
        self.name = name
        self.store = store
        self.size = size
        self.sign = sign
        self.base = base
        self.imm = imm
        self.data_reg = data_reg  # rs2 of a store, rd of a load
        self.other = other  # a floating-point or atomic access, which the stream cannot hold


# DECODE
def decode(word, length):
    if length == 2:
        return decode_compressed(word)
    opcode = bits(word, 6, 0)
    funct3 = bits(word, 14, 12)
    rd = bits(word, 11, 7)
    rs1 = bits(word, 19, 15)
    rs2 = bits(word, 24, 20)
    if opcode == 0x03:
        if funct3 not in LOADS:
            raise StreamError(f"reserved load encoding {word:08x}")
        name, size, sign = LOADS[funct3]
        return Access(name, False, size, sign, rs1, sext(bits(word, 31, 20), 12), rd)
    if opcode == 0x23:
        if funct3 not in STORES:
            raise StreamError(f"reserved store encoding {word:08x}")
        name, size = STORES[funct3]
        imm = sext(bits(word, 31, 25) << 5 | bits(word, 11, 7), 12)
        return Access(name, True, size, False, rs1, imm, rs2)
    if opcode in (0x07, 0x27):
        imm = bits(word, 31, 20) if opcode == 0x07 else bits(word, 31, 25) << 5 | bits(word, 11, 7)
        return Access("fp", opcode == 0x27, 1 << funct3, False, rs1, sext(imm, 12), 0, True)
    if opcode == 0x2F:
        return Access("amo", True, 1 << funct3, False, rs1, 0, 0, True)
    return None


def decode_compressed(word):
    quadrant = bits(word, 1, 0)
    funct3 = bits(word, 15, 13)
    if quadrant == 0:
        rs1 = 8 + bits(word, 9, 7)
        reg = 8 + bits(word, 4, 2)
        word_imm = bits(word, 12, 10) << 3 | bits(word, 6, 6) << 2 | bits(word, 5, 5) << 6
        double_imm = bits(word, 12, 10) << 3 | bits(word, 6, 5) << 6
        table = {2: ("lw", False, 4, True, word_imm), 3: ("ld", False, 8, False, double_imm),
                 6: ("sw", True, 4, False, word_imm), 7: ("sd", True, 8, False, double_imm)}
        if funct3 in table:
            name, store, size, sign, imm = table[funct3]
            return Access(name, store, size, sign, rs1, imm, reg)
        if funct3 in (1, 5):
            return Access("fp", funct3 == 5, 8, False, rs1, double_imm, 0, True)
        return None
    if quadrant == 2:
        rd = bits(word, 11, 7)
        rs2 = bits(word, 6, 2)
        lwsp = bits(word, 12, 12) << 5 | bits(word, 6, 4) << 2 | bits(word, 3, 2) << 6
        ldsp = bits(word, 12, 12) << 5 | bits(word, 6, 5) << 3 | bits(word, 4, 2) << 6
        swsp = bits(word, 12, 9) << 2 | bits(word, 8, 7) << 6
        sdsp = bits(word, 12, 10) << 3 | bits(word, 9, 7) << 6
        if funct3 == 2:
            return Access("lw", False, 4, True, 2, lwsp, rd)
        if funct3 == 3:
            return Access("ld", False, 8, False, 2, ldsp, rd)
        if funct3 == 6:
            return Access("sw", True, 4, False, 2, swsp, rs2)
        if funct3 == 7:
            return Access("sd", True, 8, False, 2, sdsp, rs2)
        if funct3 in (1, 5):
            return Access("fp", funct3 == 5, 8, False, 2, ldsp if funct3 == 1 else sdsp, 0, True)
    return None


# ELF IMAGE
class Region:
    def __init__(self, name, low, data, memory_size):
        self.name = name
        self.low = low
        self.high = low + memory_size
        self.image = bytearray(data) + bytearray(memory_size - len(data))

    def holds(self, address, size):
        return self.low <= address and address + size <= self.high


def read_regions(path):
    with open(path, "rb") as elf:
        blob = elf.read()
    if blob[:4] != b"\x7fELF" or blob[4] != 2 or blob[5] != 1:
        raise StreamError(f"{path} is not a little-endian 64-bit ELF file")
    (phoff,) = struct.unpack_from("<Q", blob, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", blob, 0x36)
    regions = {}
    for i in range(phnum):
        kind, flags, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", blob, phoff + i * phentsize)
        if kind != PT_LOAD or flags & PF_X:
            continue
        name = "rw" if flags & PF_W else "ro"
        if name in regions:
            raise StreamError(f"{path} has more than one {name} segment")
        if vaddr + memsz > REGION_LIMIT:
            raise StreamError(f"{path}: the {name} segment ends above 0x{REGION_LIMIT:x}")
        regions[name] = Region(name, vaddr, blob[offset:offset + filesz], memsz)
    if "rw" not in regions:
        raise StreamError(f"{path} has no writable data segment")
    return regions


# LOG
# The address comes from rs1 before the instruction, store data from rs2 before it
# and the load value from rd after it. Accesses wholly inside the data segment
# (which holds the stack) or the read-only segment are kept, and every load value
# must match a shadow of the two built from the ELF image and the kept stores.
def parse_log(path, regions):
    instructions = {}
    shadow = {name: bytearray(region.image) for name, region in regions.items()}
    previous = None  # pc and registers before the last instruction seen
    pc = None
    registers = []
    counts = {"instructions": 0, "dropped": 0, "loads": 0, "stores": 0}

    def region_of(address, size):
        for name, region in regions.items():
            if region.holds(address, size):
                return name, region
            if region.low < address + size and address < region.high:
                raise StreamError(
                    f"access of {size} bytes at 0x{address:x} straddles the {name} edge")
        return None, None

    def retire(state, after):
        before_pc, before = state
        if before_pc not in instructions:
            raise StreamError(f"no instruction word logged for pc 0x{before_pc:x}")
        word, length, mnemonic = instructions[before_pc]
        access = decode(word, length)
        counts["instructions"] += 1
        if access is None:
            return None
        address = (int(before[access.base], 16) + access.imm) & MASK64
        name, region = region_of(address, access.size)
        if name is None:
            counts["dropped"] += 1
            return None
        if access.other:
            raise StreamError(f"{mnemonic} at pc 0x{before_pc:x} reaches the {name} region, "
                              "and the stream holds integer loads and stores only")
        if access.name != mnemonic:
            raise StreamError(
                f"pc 0x{before_pc:x}: decoded {access.name}, the log shows {mnemonic}")
        start = address - region.low
        memory = shadow[name]
        if access.store:
            if name == "ro":
                raise StreamError(f"store to read-only data at 0x{address:x}")
            value = int(before[access.data_reg], 16) & ((1 << (8 * access.size)) - 1)
            memory[start:start + access.size] = value.to_bytes(access.size, "little")
            counts["stores"] += 1
            return f"st {address:016x} {access.size} {value:016x} {before_pc:x}"
        expected = int.from_bytes(memory[start:start + access.size], "little")
        if access.sign:
            expected = sext(expected, 8 * access.size) & MASK64
        value = expected
        if access.data_reg != 0:
            if after is None:
                raise StreamError(f"the log ends at the load at pc 0x{before_pc:x}")
            value = int(after[access.data_reg], 16)
            if value != expected:
                raise StreamError(f"load at pc 0x{before_pc:x} of 0x{address:x} returned "
                                  f"0x{value:x}, the image and earlier stores give 0x{expected:x}")
        counts["loads"] += 1
        sign = " s" if access.sign else ""
        return f"ld {address:016x} {access.size}{sign} {value:016x} {before_pc:x}"

    lines = []
    with open(path, errors="replace") as log:
        for number, text in enumerate(log, 1):
            text = text.rstrip("\n")
            if text in ("", "----------------") or text.startswith("IN:"):
                continue
            match = INSN_RE.match(text)
            if match:
                word = match.group(2)
                instructions[int(match.group(1), 16)] = (
                    int(word, 16), len(word) // 2, match.group(3))
                continue
            match = PC_RE.match(text)
            if match:
                pc = int(match.group(1), 16)
                registers = []
                continue
            if REG_RE.match(text) and pc is not None:
                registers.extend(text.split()[1::2])
                if len(registers) == 32:
                    if previous is not None:
                        line = retire(previous, registers)
                        if line:
                            lines.append(line)
                    previous = (pc, registers)
                    pc = None
                elif len(registers) > 32:
                    raise StreamError(f"{path}:{number}: more than 32 registers after one pc")
                continue
            raise StreamError(f"{path}:{number}: unparsed line: {text}")
    if previous is None:
        raise StreamError(f"{path} holds no executed instruction")
    line = retire(previous, None)
    if line:
        lines.append(line)
    return lines, counts


# STREAM
# Numbers are hex except the size in bytes. A load's value is the whole of rd,
# and a store's holds only the bytes written.
#   region rw|ro LOW HIGH           segment bounds, HIGH exclusive
#   init ADDR VALUE                 nonzero initial doubleword, little-endian
#   ld ADDR SIZE [s] VALUE PC       s marks a sign-extending load
#   st ADDR SIZE VALUE PC
def write_stream(path, regions, lines):
    with open(path + ".part", "w") as stream:
        for region in regions.values():
            stream.write(f"region {region.name} {region.low:016x} {region.high:016x}\n")
        for region in regions.values():
            for start in range(0, len(region.image), 8):
                value = int.from_bytes(region.image[start:start + 8].ljust(8, b"\0"), "little")
                if value:
                    stream.write(f"init {region.low + start:016x} {value:016x}\n")
        for line in lines:
            stream.write(line + "\n")
    os.replace(path + ".part", path)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("elf", help="trace program")
    parser.add_argument("stream", help="stream file to write")
    parser.add_argument("--log", help="keep the instruction log at this path")
    parser.add_argument("--parse-only", action="store_true",
                        help="read the log given by --log instead of running the program")
    args = parser.parse_args()
    stem = os.path.splitext(os.path.basename(args.stream))[0]
    log_path = args.log or args.stream + ".log"

    try:
        if args.parse_only and not args.log:
            raise StreamError("--parse-only needs --log")
        regions = read_regions(args.elf)
        if not args.parse_only:
            if shutil.which(QEMU) is None:
                raise StreamError(f"{QEMU} is not on PATH")
            command = [QEMU] + QEMU_OPTIONS + ["-D", log_path, args.elf]
            run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                 text=True)
            if run.returncode != 0:
                raise StreamError(
                    f"{args.elf} exited with status {run.returncode}: {run.stdout.strip()}")
        if not os.path.exists(log_path) or os.path.getsize(log_path) == 0:
            raise StreamError(f"{QEMU} wrote no log to {log_path}")
        lines, counts = parse_log(log_path, regions)
        if counts["loads"] + counts["stores"] == 0:
            raise StreamError(f"{args.elf} made no access inside its data regions")
    except (StreamError, OSError) as error:
        sys.exit(f"qemu_stream: {stem}: {error}")

    write_stream(args.stream, regions, lines)
    if not args.log:
        os.remove(log_path)
    print(f"{stem}: {counts['instructions']} instructions, {counts['loads']} loads and "
          f"{counts['stores']} stores kept, "
          f"{counts['dropped']} accesses outside the regions dropped")


if __name__ == "__main__":
    main()
