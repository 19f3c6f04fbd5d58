#!/usr/bin/env python3
"""Turn a Spike commit log into the retirement trace and side files of one test program."""

import argparse
import re
import struct
import sys

RAM_BASE = 0x80000000
RAM_SIZE = 0x100000

FLAG_CONT = 1 << 0
FLAG_BOUNDARY = 1 << 1
FLAG_FENCE = 1 << 2
FLAG_DEVICE = 1 << 3
FLAG_ATOMIC = 1 << 4
FLAG_EXCL = 1 << 5
FLAG_TRAP = 1 << 6

DST_NONE, DST_INT, DST_FP, DST_CSR = 0, 1, 2, 3

# acc_size holds the byte count and how a loaded value is extended
SIZE_SIGNED = 0x10
SIZE_NANBOX = 0x20

ACC_NONE, ACC_LOAD, ACC_DEVICE, ACC_LR, ACC_AMO, ACC_SC = range(6)

FP_BASE = 31
CSR_BASE = 63
PC_ENTRY = 95
PRIV_INDEX = 31

# The reduced builds keep x1 to x7 as entries 0 to 6 and the PC as entry 7
REDUCED_INT = 7
REDUCED_PC_ENTRY = 7

# Spike CSR number to restorable CSR index
CSR_INDEX = {
    0x001: 0, 0x002: 0, 0x003: 0,
    0x300: 1, 0x302: 2, 0x303: 3, 0x304: 4, 0x305: 5, 0x306: 6,
    0x340: 7, 0x341: 8, 0x342: 9, 0x343: 10, 0x344: 11,
    0x105: 12, 0x106: 13, 0x140: 14, 0x141: 15, 0x142: 16, 0x143: 17,
    0x180: 18, 0x30A: 19, 0x10A: 20, 0x3A0: 21, 0x3A2: 22,
}
for n in range(8):
    CSR_INDEX[0x3B0 + n] = 23 + n

# Counters and other state we never restore
CSR_IGNORED = {0x309, 0xB00, 0xB02, 0xC00, 0xC01, 0xC02}

CSR_NAMES = ["fcsr", "mstatus", "medeleg", "mideleg", "mie", "mtvec", "mcounteren",
             "mscratch", "mepc", "mcause", "mtval", "mip", "stvec", "scounteren",
             "sscratch", "sepc", "scause", "stval", "satp", "menvcfg", "senvcfg",
             "pmpcfg0", "pmpcfg2"] + ["pmpaddr%d" % n for n in range(8)] + ["priv"]

TRAP_CAUSE = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_machine_ecall": 11,
}

# AMO funct5 to AWUSER opcode
AMO_OPCODE = {0x01: 1, 0x00: 2, 0x04: 3, 0x0C: 4, 0x08: 5, 0x10: 6, 0x14: 7, 0x18: 8, 0x1C: 9}

COMMIT_RE = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
EXCEPTION_RE = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)")
TVAL_RE = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)")

MASK64 = (1 << 64) - 1


def entry_name(entry):
    if entry < FP_BASE:
        return "x%d" % (entry + 1)
    if entry < CSR_BASE:
        return "f%d" % (entry - FP_BASE)
    if entry < PC_ENTRY:
        return CSR_NAMES[entry - CSR_BASE]
    return "pc"


def entry_of(cls, index):
    if cls == DST_INT:
        return index - 1
    if cls == DST_FP:
        return FP_BASE + index
    return CSR_BASE + index


def is_device(addr):
    return not RAM_BASE <= addr < RAM_BASE + RAM_SIZE


class Memory:
    def __init__(self):
        self.bytes = {}

    def read(self, addr, size):
        return sum(self.bytes.get(addr + n, 0) << (8 * n) for n in range(size))

    def write(self, addr, size, value):
        for n in range(size):
            self.bytes[addr + n] = (value >> (8 * n)) & 0xFF

    def doublewords(self):
        for dw in sorted({a & ~7 for a in self.bytes}):
            yield dw, self.read(dw, 8)


def load_elf(path, memory):
    data = open(path, "rb").read()
    if data[:4] != b"\x7fELF" or data[4] != 2:
        sys.exit("%s: not an ELF64 file" % path)
    phoff, = struct.unpack_from("<Q", data, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", data, 0x36)
    for n in range(phnum):
        ptype, _, offset, vaddr, _, filesz, memsz = struct.unpack_from(
            "<IIQQQQQ", data, phoff + n * phentsize)
        if ptype != 1:
            continue
        for i in range(filesz):
            memory.bytes[vaddr + i] = data[offset + i]


class Record:
    __slots__ = ("pc", "cls", "index", "value", "store", "st_addr", "st_data", "st_mask",
                 "flags", "acc", "acc_addr", "acc_size", "acc_wdata", "acc_op", "acc_raw")

    def __init__(self, pc, cls=DST_NONE, index=0, value=0, flags=0):
        self.pc = pc
        self.cls = cls
        self.index = index
        self.value = value
        self.store = 0
        self.st_addr = 0
        self.st_data = 0
        self.st_mask = 0
        self.flags = flags
        self.acc = ACC_NONE
        self.acc_addr = 0
        self.acc_size = 0
        self.acc_wdata = 0
        self.acc_op = 0
        self.acc_raw = 0

    def line(self):
        fields = (self.pc, self.cls, self.index, self.value, self.store, self.st_addr,
                  self.st_data, self.st_mask, self.flags, self.acc, self.acc_addr,
                  self.acc_size, self.acc_wdata, self.acc_op, self.acc_raw)
        return " ".join("%x" % f for f in fields)


def parse_items(text):
    """Split the tail of a commit line into register writes and memory accesses."""
    writes = []
    loads = []
    stores = []
    tokens = text.split()
    i = 0
    while i < len(tokens):
        tok = tokens[i]
        if tok == "mem":
            addr = int(tokens[i + 1], 16)
            if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                digits = tokens[i + 2][2:]
                stores.append((addr, len(digits) // 2, int(digits, 16)))
                i += 3
            else:
                loads.append(addr)
                i += 2
        elif re.fullmatch(r"[xf]\d+", tok):
            writes.append((tok[0], int(tok[1:]), int(tokens[i + 1], 16)))
            i += 2
        elif re.fullmatch(r"c\d+_\w+", tok):
            writes.append(("c", int(tok[1:].split("_")[0]), int(tokens[i + 1], 16)))
            i += 2
        else:
            sys.exit("unexpected commit item %r in %r" % (tok, text))
    return writes, loads, stores


def decode(insn):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    rs2 = (insn >> 20) & 31
    kind = "other"
    size = 0
    if opcode == 0x03:
        kind, size = "load", (1 << (funct3 & 3)) | (SIZE_SIGNED if funct3 < 4 else 0)
    elif opcode == 0x07:
        kind, size = "load", (1 << (funct3 & 3)) | (SIZE_NANBOX if funct3 == 2 else 0)
    elif opcode in (0x23, 0x27):
        kind, size = "store", 1 << (funct3 & 3)
    elif opcode == 0x0F and funct3 in (0, 1):
        kind = "fence"
    elif opcode == 0x2F:
        size = (4 if funct3 == 2 else 8) | SIZE_SIGNED
        funct5 = insn >> 27
        kind = {0x02: "lr", 0x03: "sc"}.get(funct5, "amo")
    return kind, size, rs2, insn >> 27


class Converter:
    def __init__(self, memory):
        self.memory = memory
        self.records = []
        self.state = {}
        self.xregs = [0] * 32
        self.mstatus = 0
        self.mtvec = 0
        self.frm = 0
        self.fflags = 0
        self.device_reads = []
        self.instructions = 0
        self.rd_before = 0

    def emit(self, rec):
        if rec.cls != DST_NONE:
            self.state[entry_of(rec.cls, rec.index)] = rec.value
        self.records.append(rec)

    def csr_record(self, number, value, pc_after):
        if number in CSR_IGNORED:
            return None
        if number not in CSR_INDEX:
            sys.exit("write to CSR 0x%x, which the programs must not touch" % number)
        index = CSR_INDEX[number]
        if number == 0x001:
            self.fflags = value & 0x1F
        elif number == 0x002:
            self.frm = value & 7
        elif number == 0x003:
            self.fflags, self.frm = value & 0x1F, (value >> 5) & 7
        if index == 0:
            value = (self.frm << 5) | self.fflags
        elif index == 1:
            self.mstatus = value
        elif index == 5:
            self.mtvec = value
        return Record(pc_after, DST_CSR, index, value)

    def instruction(self, priv, pc, insn, items, pc_after):
        if priv != 3:
            sys.exit("instruction at 0x%x runs outside M-mode" % pc)
        writes, loads, stores = parse_items(items)
        kind, size, rs2, funct5 = decode(insn)
        self.rd_before = self.xregs[(insn >> 7) & 31]
        records = []
        last = None
        for reg, number, value in writes:
            if reg == "c":
                rec = self.csr_record(number, value, pc_after)
                # fflags and frm written together are one fcsr record
                if records and rec and records[-1].index == rec.index:
                    records.pop()
                if rec:
                    records.append(rec)
            elif reg == "x":
                if number:
                    last = Record(pc_after, DST_INT, number, value)
                    self.xregs[number] = value
            else:
                last = Record(pc_after, DST_FP, number, value)
        if last is None:
            last = records.pop() if records else Record(pc_after)
        for rec in records:
            rec.flags |= FLAG_CONT

        address = loads[0] if loads else (stores[0][0] if stores else 0)
        device = bool(loads or stores) and is_device(address)
        announce = kind == "fence" or device or kind in ("amo", "sc")
        if announce:
            self.emit(Record(pc, flags=FLAG_BOUNDARY))

        if kind == "fence":
            last.flags |= FLAG_FENCE
        if device:
            last.flags |= FLAG_DEVICE
        if kind == "amo":
            last.flags |= FLAG_ATOMIC
        if kind == "sc":
            last.flags |= FLAG_EXCL

        if loads:
            raw = self.load_raw(loads[0], size, last)
            last.acc = {"lr": ACC_LR, "amo": ACC_AMO}.get(kind, ACC_DEVICE if device else ACC_LOAD)
            last.acc_addr, last.acc_size, last.acc_raw = loads[0], size, raw
            if device:
                self.device_reads.append((loads[0], size & 0xF, raw, False))
        if kind == "amo":
            last.acc_wdata = self.xregs_before(rs2, last)
            last.acc_op = AMO_OPCODE[funct5]
        if kind == "sc":
            last.acc = ACC_SC
            last.acc_addr, last.acc_size = self.xregs_before((insn >> 15) & 31, last), size
            last.acc_wdata = self.xregs_before(rs2, last)
            last.acc_raw = last.value if last.cls == DST_INT else 0
        for addr, nbytes, value in stores:
            offset = addr & 7
            if offset + nbytes > 8:
                sys.exit("store at 0x%x crosses a doubleword" % addr)
            last.store = 1
            last.st_addr = addr & ~7
            last.st_data = (value << (8 * offset)) & MASK64
            last.st_mask = ((1 << nbytes) - 1) << offset
            self.memory.write(addr, nbytes, value)

        for rec in records:
            self.emit(rec)
        self.emit(last)
        self.instructions += 1

    def xregs_before(self, number, last):
        # rs2 may equal rd, whose new value is already in xregs
        if last.cls == DST_INT and last.index == number:
            return self.rd_before
        return self.xregs[number]

    def load_raw(self, addr, size, last):
        size &= 0xF
        mask = (1 << (8 * size)) - 1
        if is_device(addr):
            if last.cls in (DST_INT, DST_FP):
                return last.value & mask
            sys.exit("device read at 0x%x with no destination" % addr)
        raw = self.memory.read(addr, size)
        if last.cls in (DST_INT, DST_FP) and (last.value & mask) != raw:
            sys.exit("load at 0x%x returned 0x%x, memory holds 0x%x" % (addr, last.value, raw))
        return raw

    def trap(self, cause_name, epc, tval, handler):
        cause = TRAP_CAUSE[cause_name]
        mie = (self.mstatus >> 3) & 1
        status = self.mstatus & ~((3 << 11) | (1 << 7) | (1 << 3))
        status |= (mie << 7) | (3 << 11)
        self.mstatus = status

        # Spike faults a read of an address where no device answers. On the cores that read has
        # gone out and come back with an error response, so it gets its boundary record, and the
        # first trap record waits for the response and carries the device flag.
        kind, size, _, _ = decode(self.memory.read(epc, 4))
        bus_error = (cause == TRAP_CAUSE["trap_load_access_fault"] and kind == "load"
                     and is_device(tval))
        if bus_error:
            self.emit(Record(epc, flags=FLAG_BOUNDARY))
        records = [Record(handler, DST_CSR, index, value, FLAG_TRAP | FLAG_CONT)
                   for index, value in ((8, epc), (9, cause), (10, tval), (1, status))]
        records[-1].flags &= ~FLAG_CONT
        if bus_error:
            records[0].acc, records[0].acc_addr, records[0].acc_size = ACC_DEVICE, tval, size
            records[0].flags |= FLAG_DEVICE
            self.device_reads.append((tval, size & 0xF, 0, True))
        for rec in records:
            self.emit(rec)
        self.instructions += 1


def read_events(path):
    """Commit and exception events of the Spike log, in order."""
    events = []
    with open(path) as log:
        for line in log:
            m = COMMIT_RE.match(line)
            if m:
                events.append(["commit", int(m.group(1)), int(m.group(2), 16),
                               int(m.group(3), 16), m.group(4)])
                continue
            m = EXCEPTION_RE.match(line)
            if m:
                events.append(["trap", m.group(1), int(m.group(2), 16), 0])
                continue
            m = TVAL_RE.match(line)
            if m and events and events[-1][0] == "trap":
                events[-1][3] = int(m.group(1), 16)
    return events


def write_lines(path, header, lines):
    with open(path, "w") as out:
        for text in header:
            out.write("# %s\n" % text)
        for text in lines:
            out.write(text + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("elf")
    parser.add_argument("prefix")
    parser.add_argument("--start", type=lambda s: int(s, 16), required=True)
    parser.add_argument("--halt", type=lambda s: int(s, 16), required=True)
    parser.add_argument("--reduced", action="store_true",
                        help="program of the reduced builds, final registers in their numbering")
    args = parser.parse_args()

    memory = Memory()
    load_elf(args.elf, memory)
    image = sorted(memory.doublewords())

    events = read_events(args.log)
    first = next(i for i, e in enumerate(events) if e[0] == "commit" and e[2] == args.start)
    events = events[first:]
    end = next(i for i, e in enumerate(events) if e[0] == "commit" and e[2] == args.halt)
    events = events[:end + 1]

    conv = Converter(memory)
    # the privilege mode is not in the log, so boot writes it as a leading record. The reduced
    # builds have no CSR entry to take it.
    if not args.reduced:
        conv.emit(Record(args.start, DST_CSR, PRIV_INDEX, 3, FLAG_CONT))
    for n, event in enumerate(events[:-1]):
        following = events[n + 1]
        pc_after = following[2]
        if event[0] == "commit":
            _, priv, pc, insn, items = event
            conv.instruction(priv, pc, insn, items, pc_after)
        else:
            _, name, epc, tval = event
            conv.trap(name, epc, tval, pc_after)

    state = conv.state
    if args.reduced:
        outside = sorted({entry_name(e) for e in state if e >= REDUCED_INT})
        if outside:
            sys.exit("entries outside the reduced builds written: %s" % " ".join(outside))
        entries = list(range(REDUCED_INT))
    else:
        entries = list(range(PC_ENTRY))
    missing = [entry_name(e) for e in entries if e not in state]
    if missing:
        sys.exit("entries never written: %s" % " ".join(missing))
    state[PC_ENTRY] = args.halt
    numbers = entries + [REDUCED_PC_ENTRY if args.reduced else PC_ENTRY]

    note = "generated by dv/tests/cases/generate.sh, do not edit"
    write_lines(args.prefix + ".trace",
                [note, "pc cls idx value st st_addr st_data st_mask flags acc acc_addr "
                 "acc_size acc_wdata acc_op acc_raw",
                 "%d records, %d instructions" % (len(conv.records), conv.instructions)],
                [r.line() for r in conv.records])
    write_lines(args.prefix + ".mem", [note, "address data, one doubleword a line"],
                ["%x %016x" % (a, d) for a, d in image])
    write_lines(args.prefix + ".dev", [note, "address size value, one device read a line"],
                ["%x %x %x%s" % (a, n, v, " error" if e else "")
                 for a, n, v, e in conv.device_reads])
    write_lines(args.prefix + ".regs", [note, "entry value name"],
                ["%d %x %s" % (n, state[e], entry_name(e))
                 for n, e in zip(numbers, entries + [PC_ENTRY])])
    final = [(a, d) for a, d in memory.doublewords() if not is_device(a)]
    write_lines(args.prefix + ".final", [note, "address data, one doubleword a line"],
                ["%x %016x" % (a, d) for a, d in final])
    print("%s: %d records, %d instructions, %d device reads, %d bus errors" % (
        args.prefix, len(conv.records), conv.instructions, len(conv.device_reads),
        sum(1 for r in conv.device_reads if r[3])))


if __name__ == "__main__":
    main()
