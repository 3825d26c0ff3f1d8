#!/usr/bin/env python3

import re
import struct
import sys

MASK64 = (1 << 64) - 1

TRACE = re.compile(r"core\s+0: 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\) .*$")
COMMIT = re.compile(r"core\s+0: ([0-3]) 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\)(.*)$")
LABEL = re.compile(r"core\s+0: >>>>  \S+$")
EXCEPTION = re.compile(r"core\s+0: exception (\w+), epc 0x([0-9a-f]{16})$")
TVAL = re.compile(r"core\s+0:\s+tval 0x([0-9a-f]{16})$")
HEX = re.compile(r"0x[0-9a-f]+$")

CAUSES = {
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}

CSR_MSTATUS = 768
CSR_SATP = 384
CSR_MEDELEG = 770
CSR_PMPCFG0 = 928
CSR_PMPCFG2 = 930
CSR_PMPADDR0 = 944

LOAD_SIZES = {0: (1, 0), 1: (2, 0), 2: (4, 0), 3: (8, 0), 4: (1, 1), 5: (2, 1), 6: (4, 1)}
STORE_SIZES = {0: 1, 1: 2, 2: 4, 3: 8}
ATOMIC_SIZES = {2: 4, 3: 8}
VECTOR_WIDTHS = {0: 0, 5: 1, 6: 2, 7: 3}  # width field to log2 of the element bytes
VLENB = 32
CSR_VSTART = 8
CSR_VL = 3104
CSR_VTYPE = 3105
VTYPE_PREFIX = re.compile(r"(e\d+|mf?\d|l\d+)$")
AMO_FUNCTIONS = {0x01: "AMO_SWAP", 0x00: "AMO_ADD", 0x04: "AMO_XOR", 0x0c: "AMO_AND", 0x08: "AMO_OR",
                 0x10: "AMO_MIN", 0x14: "AMO_MAX", 0x18: "AMO_MINU", 0x1c: "AMO_MAXU"}


class StreamError(Exception):
    pass


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def read_elf(path):
    """Initial memory image and entry point from the PT_LOAD segments."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise StreamError(f"{path}: not a 64-bit little-endian ELF file")
    entry, phoff, shoff = struct.unpack_from("<QQQ", data, 0x18)
    phentsize, phnum, shentsize, shnum = struct.unpack_from("<HHHH", data, 0x36)
    image = {}
    for index in range(phnum):
        p_type, _, offset, _, paddr, filesz, memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + index * phentsize)
        if p_type != 1:
            continue
        for byte in range(memsz):
            image[paddr + byte] = data[offset + byte] if byte < filesz else 0
    tohost = None
    sections = [struct.unpack_from("<IIQQQQIIQQ", data, shoff + index * shentsize)
                for index in range(shnum)]
    for section in sections:
        if section[1] != 2:
            continue
        strings = sections[section[6]]
        for symbol in range(section[5] // 24):
            name_offset, _, _, _, value, _ = struct.unpack_from(
                "<IBBHQQ", data, section[4] + symbol * 24)
            start = strings[4] + name_offset
            if data[start:data.index(b"\0", start)] == b"tohost":
                tohost = value
    if tohost is None:
        raise StreamError(f"{path}: no tohost symbol")
    return image, entry, tohost


class Hart:
    """Architectural state that the log shows, and the memory that the program sees."""

    def __init__(self, image):
        self.image = image
        self.memory = dict(image)
        self.regs = [0] * 32
        self.priv = 3
        self.mstatus = 0
        self.satp = 0
        self.pmpcfg = [0, 0]
        self.pmpaddr = [0] * 16
        self.touched = set()  # lines that a completed access or a walk read
        self.table_pages = set()  # pages of the tables found by the last walk
        self.reserved = set()  # lines that a completed LR or SC reached
        self.tables_changed = True
        self.vregs = [0] * 32
        self.vl = 0
        self.vtype = 1 << 63
        self.vstart = 0
        self.vector_used = False

    def read(self, pa, size):
        return sum(self.memory.get(pa + byte, 0) << (8 * byte) for byte in range(size))

    def data_priv(self):
        if self.priv == 3 and self.mstatus >> 17 & 1:
            return self.mstatus >> 11 & 3
        return self.priv

    def mode(self):
        return self.satp >> 60 if self.data_priv() != 3 else 0

    def levels(self):
        return {0: 0, 8: 3, 9: 4}[self.satp >> 60]

    def translate(self, va):
        """PA of a completed access, following the tables in memory."""
        if self.mode() == 0:
            return va & ((1 << 56) - 1)
        levels = self.levels()
        table = (self.satp & ((1 << 44) - 1)) << 12
        for level in range(levels - 1, -1, -1):
            index = va >> (12 + 9 * level) & 511
            self.touched.add((table + 8 * index) >> 6)
            pte = self.read(table + 8 * index, 8)
            if pte & 0xe:
                offset = (1 << (12 + 9 * level)) - 1
                return ((pte >> 10 << 12) & ~offset | va & offset) & ((1 << 56) - 1)
            table = pte >> 10 << 12
        raise StreamError(f"completed access at {va:#x} has no leaf")

    def slots(self):
        """Every non-pointer entry of the tables reachable from satp: VA, level and PTE address."""
        if self.satp >> 60 == 0:
            return []
        levels = self.levels()
        va_bits = 12 + 9 * levels
        found = []

        self.table_pages = set()
        self.tables_changed = False

        def walk(table, level, va_high):
            self.table_pages.add(table >> 12)
            for line in range(64):
                self.touched.add((table >> 6) + line)
            for index in range(512):
                pte_pa = table + 8 * index
                pte = self.read(pte_pa, 8)
                va = va_high | index << (12 + 9 * level)
                if pte & 1 and not pte & 0xe and level > 0:
                    walk(pte >> 10 << 12, level - 1, va)
                else:
                    canonical = sext(va, va_bits) & MASK64
                    found.append((canonical, level, pte_pa))

        walk((self.satp & ((1 << 44) - 1)) << 12, levels - 1, 0)
        return found

    def trap(self):
        """Every trap goes to M-mode, which keeps the old privilege in MPP."""
        self.mstatus = self.mstatus & ~(3 << 11) | self.priv << 11
        self.priv = 3

    def csr_record(self):
        sum_bit = self.mstatus >> 18 & 1
        mxr = self.mstatus >> 19 & 1
        mprv = self.mstatus >> 17 & 1
        mpp = self.mstatus >> 11 & 3
        asid = self.satp >> 44 & 0xffff
        fields = [self.priv, mprv, mpp, sum_bit, mxr, self.satp >> 60, asid]
        return ("csr " + " ".join(str(value) for value in fields) +
                f" {self.pmpcfg[0]:016x} {self.pmpcfg[1]:016x} " +
                " ".join(f"{address:014x}" for address in self.pmpaddr))


def amo_compute(function, size, old, operand):
    """New memory value of an AMO over size bytes."""
    bits = 8 * size
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    if function == "AMO_SWAP":
        return operand
    if function == "AMO_ADD":
        return (old + operand) & mask
    if function == "AMO_XOR":
        return old ^ operand
    if function == "AMO_AND":
        return old & operand
    if function == "AMO_OR":
        return old | operand
    if function == "AMO_MIN":
        return old if sext(old, bits) <= sext(operand, bits) else operand
    if function == "AMO_MAX":
        return old if sext(old, bits) >= sext(operand, bits) else operand
    if function == "AMO_MINU":
        return min(old, operand)
    return max(old, operand)


def decode(insn):
    """Kind and fields of a memory-ordering instruction, None for any other."""
    opcode = insn & 0x7f
    funct3 = insn >> 12 & 7
    rd = insn >> 7 & 31
    rs1 = insn >> 15 & 31
    rs2 = insn >> 20 & 31
    if opcode == 0x03:
        if funct3 not in LOAD_SIZES:
            raise StreamError(f"unknown load {insn:08x}")
        size, unsigned = LOAD_SIZES[funct3]
        return {"kind": "load", "size": size, "unsigned": unsigned, "rd": rd, "rs1": rs1,
                "imm": sext(insn >> 20, 12)}
    if opcode == 0x23:
        if funct3 not in STORE_SIZES:
            raise StreamError(f"unknown store {insn:08x}")
        imm = (insn >> 25) << 5 | (insn >> 7 & 31)
        return {"kind": "store", "size": STORE_SIZES[funct3], "rs1": rs1, "rs2": rs2,
                "imm": sext(imm, 12)}
    if opcode == 0x0f and funct3 == 0:
        fm = insn >> 28
        return {"kind": "fence", "pred": insn >> 24 & 15, "succ": insn >> 20 & 15,
                "tso": int(fm == 8), "fence_i": 0}
    if opcode == 0x0f and funct3 == 1:
        return {"kind": "fence", "pred": 0, "succ": 0, "tso": 0, "fence_i": 1}
    if opcode == 0x73 and funct3 == 0 and insn >> 25 == 0x09:
        return {"kind": "sfence", "rs1": rs1, "rs2": rs2}
    if opcode == 0x73 and insn == 0x10200073:
        raise StreamError("sret is not supported by the stream")
    if opcode == 0x2f:
        funct5 = insn >> 27
        if funct3 not in ATOMIC_SIZES:
            raise StreamError(f"unknown atomic {insn:08x}")
        fields = {"kind": "atomic", "size": ATOMIC_SIZES[funct3], "rd": rd, "rs1": rs1, "rs2": rs2,
                  "imm": 0, "aq": insn >> 26 & 1, "rl": insn >> 25 & 1}
        if funct5 == 0x02 and rs2 == 0:
            fields["op"] = "LR"
            fields["function"] = "AMO_SWAP"
        elif funct5 == 0x03:
            fields["op"] = "SC"
            fields["function"] = "AMO_SWAP"
        elif funct5 in AMO_FUNCTIONS:
            fields["op"] = "AMO"
            fields["function"] = AMO_FUNCTIONS[funct5]
        else:
            raise StreamError(f"unknown atomic {insn:08x}")
        return fields
    if opcode in (0x07, 0x27):
        return decode_vector(insn)
    return None


def decode_vector(insn):
    """Descriptor fields of a vector load or store, in the terms of the LSU's dispatch descriptor."""
    width = insn >> 12 & 7
    if width not in VECTOR_WIDTHS:
        raise StreamError(f"floating-point memory instruction {insn:08x} is not supported by the stream")
    if insn >> 28 & 1:
        raise StreamError(f"vector memory instruction {insn:08x} sets mew")
    store = (insn & 0x7f) == 0x27
    mop = insn >> 26 & 3
    umop = insn >> 20 & 31
    fields = {"kind": "vstore" if store else "vload", "eew": VECTOR_WIDTHS[width], "nf": insn >> 29 & 7,
              "vm": insn >> 25 & 1, "vd": insn >> 7 & 31, "rs1": insn >> 15 & 31, "rs2": umop,
              "ff": 0, "mode": None}
    if mop == 0:
        if umop == 0:
            fields["mode"] = "VMODE_UNIT"
        elif umop == 0x10 and not store:
            fields["mode"] = "VMODE_UNIT"
            fields["ff"] = 1
        elif umop == 0x08:
            fields["mode"] = "VMODE_WHOLE"
        elif umop == 0x0b:
            fields["mode"] = "VMODE_MASK"
            fields["eew"] = 0
    else:
        fields["mode"] = {1: "VMODE_IDX_UNORD", 2: "VMODE_STRIDED", 3: "VMODE_IDX_ORD"}[mop]
    if fields["mode"] is None:
        raise StreamError(f"unknown vector memory instruction {insn:08x}")
    return fields


class VectorOp:
    """Shape and element accesses of one vector load or store, by the rules of the interface note."""

    def __init__(self, fields, hart):
        self.fields = fields
        self.mode = fields["mode"]
        self.store = fields["kind"] == "vstore"
        self.eew = fields["eew"]
        self.sew = hart.vtype >> 3 & 7
        self.lmul = hart.vtype & 7
        self.vl = hart.vl
        self.vstart = hart.vstart
        self.vm = fields["vm"]
        self.ff = fields["ff"]
        self.vd = fields["vd"]
        self.vs2 = fields["rs2"] if self.indexed() else 0
        self.nf = fields["nf"]
        self.base = hart.regs[fields["rs1"]] & MASK64
        self.stride = hart.regs[fields["rs2"]] & MASK64 if self.mode == "VMODE_STRIDED" else 0
        if self.mode in ("VMODE_WHOLE", "VMODE_MASK") and not self.vm:
            raise StreamError("masked whole-register or mask memory instruction")
        if self.mode == "VMODE_WHOLE" and self.nf not in (0, 1, 3, 7):
            raise StreamError(f"whole-register access of {self.nf + 1} registers")

    def indexed(self):
        return self.mode in ("VMODE_IDX_UNORD", "VMODE_IDX_ORD")

    def lmul_log2(self):
        return self.lmul - 8 if self.lmul >= 4 else self.lmul

    def data_bytes(self):
        if self.mode == "VMODE_MASK":
            return 1
        return 1 << (self.sew if self.indexed() else self.eew)

    def field_count(self):
        return 1 if self.mode in ("VMODE_WHOLE", "VMODE_MASK") else self.nf + 1

    def field_regs(self):
        if self.mode == "VMODE_WHOLE":
            return self.nf + 1
        if self.mode == "VMODE_MASK":
            return 1
        emul = self.lmul_log2() if self.indexed() else self.eew - self.sew + self.lmul_log2()
        return 1 << emul if emul > 0 else 1

    def group_regs(self):
        return self.field_count() * self.field_regs()

    def evl(self):
        if self.mode == "VMODE_WHOLE":
            return self.field_regs() * VLENB // self.data_bytes()
        if self.mode == "VMODE_MASK":
            return (self.vl + 7) // 8
        return self.vl

    def accesses(self, hart, last=None):
        """Active accesses in order: element, field, VA and the first byte in the register group."""
        width = self.data_bytes()
        found = []
        end = self.evl() if last is None else min(last, self.evl())
        for i in range(self.vstart, end):
            if not self.vm and not hart.vregs[0] >> i & 1:
                continue
            for f in range(self.field_count()):
                if self.mode == "VMODE_STRIDED":
                    va = self.base + i * self.stride + f * width
                elif self.indexed():
                    ibytes = 1 << self.eew
                    offset = i * ibytes
                    register = hart.vregs[self.vs2 + offset // VLENB]
                    index = register >> (8 * (offset % VLENB)) & ((1 << (8 * ibytes)) - 1)
                    va = self.base + index + f * width
                else:
                    va = self.base + (i * self.field_count() + f) * width
                found.append((i, f, va & MASK64, f * self.field_regs() * VLENB + i * width))
        return found

    def record(self, cause, tval, stop, vl_out):
        """The stream line of the op."""
        kind = "S" if self.store else "L"
        return (f"vop {kind} {self.mode} {self.eew} {self.sew} {self.lmul} {self.nf} {self.vm} {self.ff} "
                f"{self.vl} {self.vstart} {self.vd} {self.vs2} {self.base:016x} {self.stride:016x} "
                f"{cause} {tval:016x} {stop} {vl_out}")


def misaligned_atomic_cause(hart, fields, cause, tval):
    """Spike raises an access fault for a misaligned atomic before it translates, where the LSU raises
    address-misaligned (4 for LR, 6 otherwise). Both are legal, and the stream takes the LSU's cause, so a
    program may place a misaligned atomic only where the aligned one would complete."""
    va = hart.regs[fields["rs1"]] & MASK64
    if va % fields["size"] == 0 or tval != va:
        return cause
    if cause not in (5, 7):
        raise StreamError(f"misaligned atomic at {va:#x} trapped with cause {cause} on Spike")
    return 4 if fields["op"] == "LR" else 6


def check_partial_store(hart, fields, data, tval, where):
    """Spike writes the first page of a page-crossing store whose second page faults, and the LSU
    writes nothing, so a program may only do this where the first page already holds those bytes."""
    va = (hart.regs[fields["rs1"]] + fields["imm"]) & MASK64
    first_bytes = 4096 - va % 4096
    if first_bytes >= fields["size"] or tval == va:
        return
    for byte in range(first_bytes):
        if hart.memory.get(hart.translate(va + byte), 0) != data >> (8 * byte) & 0xff:
            raise StreamError(f"{where}: the store at {va:#x} faults in its second page after Spike "
                              "wrote new bytes into its first page, which the LSU never does")


def parse_writes(text, where):
    """Register, CSR and memory fields of a commit line."""
    tokens = text.split()
    writes = {"x": {}, "csr": {}, "mem": [], "v": {}}
    position = 0
    # A vector instruction's line starts with its SEW, LMUL and vl.
    while position < min(3, len(tokens)) and VTYPE_PREFIX.match(tokens[position]):
        position += 1
    while position < len(tokens):
        name = tokens[position]
        if name == "mem":
            if position + 1 >= len(tokens) or not HEX.match(tokens[position + 1]):
                raise StreamError(f"{where}: mem without an address")
            address = int(tokens[position + 1], 16)
            data = None
            position += 2
            if position < len(tokens) and HEX.match(tokens[position]):
                data = int(tokens[position], 16)
                position += 1
            writes["mem"].append((address, data))
            continue
        if position + 1 >= len(tokens) or not HEX.match(tokens[position + 1]):
            raise StreamError(f"{where}: field {name} without a value")
        value = int(tokens[position + 1], 16)
        position += 2
        match = re.fullmatch(r"x(\d+)", name)
        if match:
            writes["x"][int(match.group(1))] = value
            continue
        match = re.fullmatch(r"c(\d+)_\w+", name)
        if match:
            writes["csr"][int(match.group(1))] = value
            continue
        match = re.fullmatch(r"v(\d+)", name)
        if match:
            writes["v"][int(match.group(1))] = value
            continue
        raise StreamError(f"{where}: unknown field {name}")
    return writes


def convert(elf_path, log_path):
    image, entry, tohost = read_elf(elf_path)
    hart = Hart(image)
    records = []
    last_csr = None
    last_slots = None
    started = False
    pending = None  # traced instruction waiting for its commit or exception
    trap = None  # exception waiting for its tval line
    ops = 0
    finished = False
    deferred = None  # completed vector access, which a trap on the next line may still take back
    partial = None  # fields that Spike printed for a vector access ahead of its trap

    def sync_state():
        nonlocal last_csr, last_slots
        record = hart.csr_record()
        if record != last_csr:
            records.append(record)
            last_csr = record
        if hart.mode() == 0 or not hart.tables_changed:
            return
        slots = hart.slots()
        if slots != last_slots:
            records.append("pages")
            records.extend(f"leaf {va:016x} {level} {pte_pa:014x}" for va, level, pte_pa in slots)
            last_slots = slots

    def emit_op(fields, pc, value, cause, tval, where):
        nonlocal ops
        if fields["kind"] in ("load", "store"):
            va = (hart.regs[fields["rs1"]] + fields["imm"]) & MASK64
            sync_state()
            kind = "L" if fields["kind"] == "load" else "S"
            unsigned = fields.get("unsigned", 0)
            records.append(f"op {kind} {va:016x} {fields['size']} {unsigned} {value:016x} "
                           f"{cause} {tval:016x}")
            ops += 1
            return va
        if fields["kind"] == "atomic":
            va = hart.regs[fields["rs1"]] & MASK64
            sync_state()
            operand = 0 if fields["op"] == "LR" else hart.regs[fields["rs2"]]
            records.append(f"atomic {fields['op']} {fields['function']} {va:016x} {fields['size']} "
                           f"{fields['aq']} {fields['rl']} {operand:016x} {value:016x} {cause} "
                           f"{tval:016x}")
            ops += 1
            return va
        if fields["kind"] == "fence":
            if cause:
                raise StreamError(f"{where}: fence at {pc:#x} trapped")
            records.append(f"fence {fields['pred']} {fields['succ']} {fields['tso']} "
                           f"{fields['fence_i']}")
            ops += 1
            return None
        if cause:
            raise StreamError(f"{where}: sfence.vma at {pc:#x} trapped")
        sync_state()
        rs1_value = hart.regs[fields["rs1"]]
        rs2_value = hart.regs[fields["rs2"]]
        records.append(f"sfence {int(fields['rs1'] == 0)} {int(fields['rs2'] == 0)} "
                       f"{rs1_value:016x} {rs2_value & 0xffff:04x}")
        ops += 1
        return None

    def atomic_commit(fields, writes, where):
        """Checks an atomic's logged read, write and rd against the tracked memory and emits it."""
        nonlocal finished
        size = fields["size"]
        va = hart.regs[fields["rs1"]] & MASK64
        reads = [address for address, data in writes["mem"] if data is None]
        stores = [(address, data) for address, data in writes["mem"] if data is not None]
        pa = hart.translate(va)
        old = sext(hart.read(pa, size), 8 * size) & MASK64
        if fields["op"] == "SC":
            if reads or len(stores) > 1:
                raise StreamError(f"{where}: SC with a logged read or more than one write")
            value = 0 if stores else 1
        else:
            if len(reads) != 1 or reads[0] != va:
                raise StreamError(f"{where}: {fields['op']} without exactly one read at {va:#x}")
            value = old
        if fields["rd"] != 0 and writes["x"].get(fields["rd"]) != value:
            raise StreamError(f"{where}: {fields['op']} result in the log differs from {value:#x}")
        if fields["op"] == "LR" and stores:
            raise StreamError(f"{where}: LR with a logged write")
        if fields["op"] == "AMO" and len(stores) != 1:
            raise StreamError(f"{where}: AMO without exactly one write")
        if stores:
            address, data = stores[0]
            operand = hart.regs[fields["rs2"]]
            expected = (operand if fields["op"] == "SC" else
                        amo_compute(fields["function"], size, old, operand))
            if address != va or data != expected & ((1 << (8 * size)) - 1):
                raise StreamError(f"{where}: {fields['op']} write {data:#x} at {address:#x} differs "
                                  f"from {expected:#x} at {va:#x}")
        emit_op(fields, 0, value, 0, 0, where)
        if fields["op"] != "AMO":
            hart.reserved.add(pa >> 6)
        for byte in range(size):
            hart.touched.add((pa + byte) >> 6)
        if stores:
            for byte in range(size):
                hart.memory[pa + byte] = stores[0][1] >> (8 * byte) & 0xff
                if (pa + byte) >> 12 in hart.table_pages:
                    hart.tables_changed = True
            if pa == tohost:
                finished = True

    def vector_start():
        """Spike starts with every vector register zero, and the stream says so before the first use."""
        if not hart.vector_used:
            hart.vector_used = True
            records.extend(f"vreg {register} {0:064x}" for register in range(32))

    def group_byte(first, offset):
        return hart.vregs[first + offset // VLENB] >> (8 * (offset % VLENB)) & 0xff

    def set_group_byte(first, offset, value):
        register = first + offset // VLENB
        shift = 8 * (offset % VLENB)
        hart.vregs[register] = hart.vregs[register] & ~(0xff << shift) | value << shift

    def vector_shape(op, where):
        # Whole-register accesses ignore vtype and vl.
        if op.mode != "VMODE_WHOLE" and hart.vtype >> 63:
            raise StreamError(f"{where}: vector memory instruction with vtype.vill set")
        if op.mode != "VMODE_WHOLE" and hart.vtype >> 6 & 3:
            raise StreamError(f"{where}: the stream compares tail- and mask-undisturbed results only, "
                              "so vtype must have vta and vma clear")
        if op.vd + op.group_regs() > 32:
            raise StreamError(f"{where}: register group v{op.vd} of {op.group_regs()} passes v31")

    def vector_perform(op, accesses, where):
        """Applies accesses to the tracked registers or memory and returns them as (VA, data)."""
        width = op.data_bytes()
        done = []
        for _, _, va, offset in accesses:
            if va % width:
                raise StreamError(f"{where}: element at {va:#x} is not aligned, which Spike performs "
                                  "and the LSU traps")
            data = 0
            for byte in range(width):
                pa = hart.translate(va + byte)
                hart.touched.add(pa >> 6)
                if op.store:
                    value = group_byte(op.vd, offset + byte)
                    hart.memory[pa] = value
                    if pa >> 12 in hart.table_pages:
                        hart.tables_changed = True
                else:
                    value = hart.memory.get(pa, 0)
                    set_group_byte(op.vd, offset + byte, value)
                data |= value << (8 * byte)
            done.append((va, data))
        return done

    def vector_csrs(writes):
        for csr, value in writes["csr"].items():
            if csr == CSR_VSTART:
                hart.vstart = value
            elif csr == CSR_VL:
                hart.vl = value
            elif csr == CSR_VTYPE:
                hart.vtype = value

    def vector_commit(fields, writes, where):
        """Runs a completed vector load or store on the tracked state and checks it against the log."""
        nonlocal ops
        op = VectorOp(fields, hart)
        vector_start()
        sync_state()
        vector_shape(op, where)
        last = None
        vl_out = op.vl
        if op.ff and CSR_VL in writes["csr"]:
            vl_out = writes["csr"][CSR_VL]
            if not 0 < vl_out < op.vl:
                raise StreamError(f"{where}: fault-only-first load trimmed vl from {op.vl} to {vl_out}")
            last = vl_out
        elif CSR_VL in writes["csr"] and writes["csr"][CSR_VL] != op.vl:
            raise StreamError(f"{where}: vector access changed vl")
        done = vector_perform(op, op.accesses(hart, last), where)
        logged = writes["mem"]
        if [va for va, _ in done] != [address for address, _ in logged]:
            raise StreamError(f"{where}: {len(logged)} element addresses in the log differ from the "
                              f"{len(done)} of the descriptor")
        if op.store and [data for _, data in done] != [data for _, data in logged]:
            raise StreamError(f"{where}: vector store data in the log differs from the registers")
        for register, value in writes["v"].items():
            if not op.vd <= register < op.vd + op.group_regs() or op.store:
                raise StreamError(f"{where}: vector access wrote v{register} outside its group")
            if hart.vregs[register] != value:
                raise StreamError(f"{where}: v{register} in the log is {value:#x}, "
                                  f"the loaded elements give {hart.vregs[register]:#x}")
        records.append(op.record(0, 0, 0, vl_out))
        if not op.store:
            records.extend(f"vdata {register} {hart.vregs[register]:064x}"
                           for register in range(op.vd, op.vd + op.group_regs()))
        ops += 1
        vector_csrs(writes)

    def vector_trap(fields, partial, cause, tval, where):
        """A vector access trapped at element vstart. Spike reports vstart on the line it prints ahead of
        the exception. Elements below vstart are done, and for a store also the fields of the stop element
        ahead of the faulting one."""
        nonlocal ops
        op = VectorOp(fields, hart)
        vector_start()
        sync_state()
        vector_shape(op, where)
        stop = op.vstart
        if partial is not None:
            stop = partial["csr"].get(CSR_VSTART, op.vstart)
        accesses = op.accesses(hart)
        position = next((n for n, (element, _, va, _) in enumerate(accesses)
                         if element == stop and va == tval), None)
        if position is None:
            raise StreamError(f"{where}: no active access of element {stop} is at tval {tval:#x}")
        if op.ff and stop > 0:
            raise StreamError(f"{where}: fault-only-first load trapped past element 0")
        if partial is not None and not op.store:
            if [va for _, _, va, _ in accesses[:position]] != [address for address, _ in partial["mem"]]:
                raise StreamError(f"{where}: reads ahead of the trap differ from the descriptor")
        before = accesses[:position] if op.store else [access for access in accesses if access[0] < stop]
        vector_perform(op, before, where)
        records.append(op.record(cause, tval, stop, op.vl))
        ops += 1
        hart.vstart = stop

    with open(log_path, encoding="ascii", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            where = f"{log_path}:{number}"
            if deferred is not None:
                # Spike prints a line for a vector access that traps, with vstart set to the stop element.
                match = EXCEPTION.fullmatch(line)
                if match and int(match.group(2), 16) == deferred[2]:
                    if match.group(1) not in CAUSES or CAUSES[match.group(1)] in (8, 9):
                        raise StreamError(f"{where}: unexpected {match.group(1)} at a vector access")
                    trap = (match.group(1), deferred[0], deferred[2])
                    partial = deferred[1]
                    deferred = None
                    continue
                vector_commit(deferred[0], deferred[1], deferred[3])
                deferred = None
            if finished:
                # Spike runs on for a while after the write to tohost, in the final loop.
                match = COMMIT.fullmatch(line)
                if not (TRACE.fullmatch(line) or LABEL.fullmatch(line) or match and not match.group(4)):
                    raise StreamError(f"{where}: cannot parse '{line}' after the end of the program")
                continue
            if trap is not None:
                match = TVAL.fullmatch(line)
                if not match:
                    raise StreamError(f"{where}: expected the tval of {trap[0]}")
                name, fields, pc = trap
                trap = None
                tval = int(match.group(1), 16)
                if fields is None:
                    raise StreamError(f"{where}: {name} at {pc:#x} is not a data access trap")
                cause = CAUSES[name]
                if fields["kind"] in ("vload", "vstore"):
                    vector_trap(fields, partial, cause, tval, where)
                    partial = None
                    hart.trap()
                    continue
                if fields is not None and fields["kind"] == "atomic":
                    cause = misaligned_atomic_cause(hart, fields, cause, tval)
                data = 0
                if fields["kind"] == "store":
                    data = hart.regs[fields["rs2"]] & ((1 << (8 * fields["size"])) - 1)
                    check_partial_store(hart, fields, data, tval, where)
                emit_op(fields, pc, data, cause, tval, where)
                hart.trap()
                continue
            if TRACE.fullmatch(line):
                match = TRACE.fullmatch(line)
                pending = (int(match.group(1), 16), int(match.group(2), 16))
                continue
            if LABEL.fullmatch(line):
                continue
            match = EXCEPTION.fullmatch(line)
            if match:
                name, epc = match.group(1), int(match.group(2), 16)
                if not started:
                    raise StreamError(f"{where}: {name} before the program started")
                if name not in CAUSES:
                    raise StreamError(f"{where}: unexpected {name} at {epc:#x}")
                if pending is None or pending[0] != epc:
                    raise StreamError(f"{where}: {name} at {epc:#x} without its instruction")
                fields = decode(pending[1])
                pending = None
                if CAUSES[name] in (8, 9):
                    hart.trap()
                    continue
                trap = (name, fields, epc)
                continue
            match = COMMIT.fullmatch(line)
            if not match:
                raise StreamError(f"{where}: cannot parse '{line}'")
            priv, pc, insn = int(match.group(1)), int(match.group(2), 16), int(match.group(3), 16)
            if pending is None or pending != (pc, insn):
                raise StreamError(f"{where}: commit at {pc:#x} without its trace line")
            pending = None
            writes = parse_writes(match.group(4), where)
            if not started:
                if pc != entry:
                    # Boot code ahead of the program only sets registers.
                    for register, value in writes["x"].items():
                        hart.regs[register] = value
                    continue
                started = True
            if priv != hart.priv:
                raise StreamError(f"{where}: log says privilege {priv}, tracked {hart.priv}")
            fields = decode(insn)
            if fields is not None and fields["kind"] in ("vload", "vstore"):
                if writes["x"]:
                    raise StreamError(f"{where}: vector access wrote an integer register")
                deferred = (fields, writes, pc, where)
                continue
            if writes["v"]:
                vector_start()
                for register, value in writes["v"].items():
                    hart.vregs[register] = value
                    records.append(f"vreg {register} {value:064x}")
            vector_csrs(writes)
            if fields is not None:
                if fields["kind"] == "load":
                    if fields["rd"] == 0 or fields["rd"] not in writes["x"]:
                        raise StreamError(f"{where}: load without a logged destination value")
                    if len(writes["mem"]) != 1 or writes["mem"][0][1] is not None:
                        raise StreamError(f"{where}: load without exactly one read address")
                    va = emit_op(fields, pc, writes["x"][fields["rd"]], 0, 0, where)
                    if va != writes["mem"][0][0]:
                        raise StreamError(f"{where}: load address {va:#x} differs from the log")
                    for byte in range(fields["size"]):
                        hart.touched.add(hart.translate(va + byte) >> 6)
                elif fields["kind"] == "store":
                    if len(writes["mem"]) != 1 or writes["mem"][0][1] is None:
                        raise StreamError(f"{where}: store without exactly one write")
                    data = writes["mem"][0][1]
                    mask = (1 << (8 * fields["size"])) - 1
                    if data != hart.regs[fields["rs2"]] & mask:
                        raise StreamError(f"{where}: store data differs from the register")
                    va = emit_op(fields, pc, data, 0, 0, where)
                    if va != writes["mem"][0][0]:
                        raise StreamError(f"{where}: store address {va:#x} differs from the log")
                    for byte in range(fields["size"]):
                        pa = hart.translate(va + byte)
                        hart.memory[pa] = data >> (8 * byte) & 0xff
                        hart.touched.add(pa >> 6)
                        if pa >> 12 in hart.table_pages:
                            hart.tables_changed = True
                    if hart.translate(va) == tohost:
                        finished = True
                elif fields["kind"] == "atomic":
                    atomic_commit(fields, writes, where)
                else:
                    emit_op(fields, pc, 0, 0, 0, where)
            elif writes["mem"]:
                raise StreamError(f"{where}: memory access by an instruction the stream does not know")
            for register, value in writes["x"].items():
                if register != 0:
                    hart.regs[register] = value
            mret = insn == 0x30200073
            if mret:
                hart.priv = hart.mstatus >> 11 & 3
            for csr, value in writes["csr"].items():
                if csr == CSR_MSTATUS:
                    hart.mstatus = value
                elif csr == CSR_SATP:
                    hart.satp = value
                    hart.tables_changed = True
                elif csr == CSR_MEDELEG and value != 0:
                    raise StreamError(f"{where}: traps must not be delegated")
                elif csr == CSR_PMPCFG0:
                    hart.pmpcfg[0] = value
                elif csr == CSR_PMPCFG2:
                    hart.pmpcfg[1] = value
                elif CSR_PMPADDR0 <= csr < CSR_PMPADDR0 + 16:
                    hart.pmpaddr[csr - CSR_PMPADDR0] = value
    if deferred is not None:
        raise StreamError(f"{log_path}: the log ends at a vector access")
    if not finished:
        raise StreamError(f"{log_path}: the program never wrote tohost")
    if not started or ops == 0:
        raise StreamError(f"{log_path}: no memory operation of the program was found")

    lines = [f"stream {ops}"]
    lines.extend(f"reserved {line << 6:014x}" for line in sorted(hart.reserved))
    for line in sorted(hart.touched):
        data = bytes(image.get((line << 6) + byte, 0) for byte in range(64))
        lines.append(f"image {line << 6:014x} {data[::-1].hex()}")
    lines.extend(records)
    for line in sorted(hart.touched):
        data = bytes(hart.memory.get((line << 6) + byte, 0) for byte in range(64))
        lines.append(f"final {line << 6:014x} {data[::-1].hex()}")
    lines.append("end")
    return lines


def main():
    if len(sys.argv) != 4:
        print("usage: log_to_stream.py PROGRAM.elf SPIKE.log OUT.stream", file=sys.stderr)
        return 2
    try:
        lines = convert(sys.argv[1], sys.argv[2])
    except (StreamError, OSError, UnicodeDecodeError) as error:
        print(f"log_to_stream: {error}", file=sys.stderr)
        return 1
    with open(sys.argv[3], "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
