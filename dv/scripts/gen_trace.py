#!/usr/bin/env python3
import argparse
import gzip
import sys

from elftools.elf.elffile import ELFFile
from unicorn import UC_ARCH_RISCV, UC_HOOK_CODE, UC_HOOK_INTR, UC_MODE_RISCV64, Uc, UcError
from unicorn.riscv_const import UC_RISCV_REG_X0

TIMED_START = 0x00102013  # slti x0, x0, 1
TIMED_END = 0x00202013  # slti x0, x0, 2
INSTRUCTION_LIMIT = 50_000_000
LINE_BYTES = 64
PAGE_BYTES = 0x1000
UNTAINTED = -1

LOAD, OTHER, START, END = range(4)

SOURCES_BY_OPCODE = {
    0x13: 1, 0x1B: 1,  # op-imm
    0x33: 2, 0x3B: 2,  # op, including M
    0x37: 0, 0x17: 0, 0x6F: 0, 0x67: 0, 0x73: 0,  # lui, auipc, jal, jalr, system
    0x23: None, 0x63: None, 0x0F: None,  # store, branch, fence
}


def decode(word):
    if word == TIMED_START:
        return START, 0, (), 0
    if word == TIMED_END:
        return END, 0, (), 0
    if word & 3 != 3:
        raise ValueError(f"compressed instruction {word:08x}")

    opcode = word & 0x7F
    rd = (word >> 7) & 31
    rs1 = (word >> 15) & 31
    rs2 = (word >> 20) & 31

    if opcode == 0x03:
        offset = (word >> 20) - (1 << 12 if word >> 31 else 0)
        return LOAD, rd, (rs1,), offset
    if opcode not in SOURCES_BY_OPCODE:
        raise ValueError(f"unsupported opcode in {word:08x}")

    # Link and CSR results carry no load data, so their sources stay empty.
    sources = SOURCES_BY_OPCODE[opcode]
    if sources is None:
        return OTHER, 0, (), 0
    return OTHER, rd, (rs1, rs2)[:sources], 0


class Tracer:
    def __init__(self):
        self.decoded = {}
        self.tracing = False
        self.finished = False
        self.error = None
        self.taint = [UNTAINTED] * 32
        self.records = []
        self.pending = 0
        self.instructions = 0
        self.loads = 0
        self.lines = set()
        self.first_touches = []

    def step(self, uc, address, size, _):
        try:
            op = self.decoded.get(address)
            if op is None:
                if size != 4:
                    raise ValueError(f"instruction of {size} bytes")
                op = decode(int.from_bytes(uc.mem_read(address, 4), "little"))
                self.decoded[address] = op
            self.execute(uc, address, op)
        except Exception as error:
            self.error = f"pc {address:x}: {error}"
            uc.emu_stop()

    def execute(self, uc, address, op):
        kind, rd, sources, offset = op
        if not self.tracing:
            self.tracing = kind == START
            return
        if kind == END:
            self.finished = True
            uc.emu_stop()
            return
        if kind == START:
            raise ValueError("second start marker")

        self.instructions += 1
        if kind == LOAD:
            self.flush()
            base = sources[0]
            vaddr = (uc.reg_read(UC_RISCV_REG_X0 + base) + offset) & (2**64 - 1)
            producer = self.taint[base]
            dep = 0 if producer == UNTAINTED else self.loads - producer
            self.records.append(f"L {address:x} {vaddr:x} {dep}")
            if vaddr // LINE_BYTES not in self.lines:
                self.lines.add(vaddr // LINE_BYTES)
                self.first_touches.append(self.instructions)
            newest = self.loads
            self.loads += 1
        else:
            self.pending += 1
            newest = max((self.taint[s] for s in sources), default=UNTAINTED)
        if rd != 0:
            self.taint[rd] = newest

    def flush(self):
        if self.pending:
            self.records.append(f"N {self.pending}")
            self.pending = 0

    def interrupt(self, uc, number, _):
        self.error = f"exception {number} before the end marker"
        uc.emu_stop()


def load_elf(path):
    with open(path, "rb") as stream:
        elf = ELFFile(stream)
        segments = [(s["p_vaddr"], s["p_memsz"], s.data())
                    for s in elf.iter_segments() if s["p_type"] == "PT_LOAD"]
        data = elf.get_section_by_name(".kdata")
        return elf["e_entry"], segments, data["sh_addr"], data["sh_size"]


def run(path):
    entry, segments, data_base, data_bytes = load_elf(path)

    # MEMORY
    # One span covers every segment, including the stack and kernel data,
    # because the code and data segments can share a page.
    low = min(vaddr for vaddr, _, _ in segments) & ~(PAGE_BYTES - 1)
    high = max(vaddr + size for vaddr, size, _ in segments)
    high = (high + PAGE_BYTES - 1) & ~(PAGE_BYTES - 1)
    uc = Uc(UC_ARCH_RISCV, UC_MODE_RISCV64)
    uc.mem_map(low, high - low)
    for vaddr, _, contents in segments:
        uc.mem_write(vaddr, contents)

    # EMULATION
    tracer = Tracer()
    uc.hook_add(UC_HOOK_CODE, tracer.step)
    uc.hook_add(UC_HOOK_INTR, tracer.interrupt)
    try:
        uc.emu_start(entry, 0, count=INSTRUCTION_LIMIT)
    except UcError as error:
        tracer.error = tracer.error or f"{error}"
    if tracer.error:
        sys.exit(f"{path}: {tracer.error}")
    if not tracer.finished:
        sys.exit(f"{path}: no end marker within {INSTRUCTION_LIMIT} instructions")
    tracer.flush()
    return tracer, data_base, data_bytes


def main():
    parser = argparse.ArgumentParser(description="Turn a kernel ELF into a committed-load trace.")
    parser.add_argument("elf")
    parser.add_argument("--kernel", required=True)
    parser.add_argument("--source", required=True, help="kernel source as named in the header")
    parser.add_argument("--flags", required=True, help="compile flags as named in the header")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    tracer, data_base, data_bytes = run(args.elf)

    # The spacing is taken between first touches, so a second pass over lines
    # already seen does not halve it.
    lines = len(tracer.lines)
    touches = tracer.first_touches
    spacing = (touches[-1] - touches[0]) / (len(touches) - 1) if len(touches) > 1 else 0.0
    header = [
        f"# generated by dv/scripts/gen_trace.py from {args.source} with {args.flags}; do not edit",
        f"# kernel {args.kernel}",
        f"# instructions {tracer.instructions}",
        f"# loads {tracer.loads}",
        f"# data_base {data_base:x}",
        f"# data_bytes {data_bytes}",
        f"# distinct_lines {lines}",
        f"# instructions_per_new_line {spacing:.1f}",
    ]

    # Zero mtime and no file name in the gzip header keep the output identical between runs.
    with open(args.output, "wb") as raw:
        with gzip.GzipFile(filename="", mode="wb", fileobj=raw, mtime=0, compresslevel=9) as stream:
            stream.write(("\n".join(header + tracer.records) + "\n").encode())


if __name__ == "__main__":
    main()
