#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys

CAUSES = {
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}
MODES = {0: "bare", 8: "sv39", 9: "sv48"}
PRIVS = {0: "U", 1: "S", 3: "M"}
PROBE_FIELDS = ["seq", "satp", "priv", "sum", "mxr", "store", "fof", "size", "count"]

DISASM = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x[0-9a-f]+\)\s")
COMMIT = re.compile(r"^core\s+\d+: \d 0x([0-9a-f]+) \(0x[0-9a-f]+\)(.*)$")
EXCEPTION = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)")
TVAL = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)")


def symbols(nm, elf):
    table = {}
    listing = subprocess.run([nm, elf], capture_output=True, text=True, check=True).stdout
    for line in listing.splitlines():
        fields = line.split()
        if len(fields) == 3:
            table[fields[2]] = int(fields[0], 16)
    return table


class Memory:
    def __init__(self):
        self.bytes = {}

    def store(self, address, digits):
        value = int(digits, 16)
        for i in range(len(digits) // 2):
            self.bytes[address + i] = (value >> (8 * i)) & 0xFF

    def word(self, address):
        return sum(self.bytes.get(address + i, 0) << (8 * i) for i in range(8))


def commit_fields(rest):
    tokens = rest.split()
    stores = []
    registers = {}
    i = 0
    while i < len(tokens):
        if tokens[i] == "mem":
            address = int(tokens[i + 1], 16)
            if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                stores.append((address, tokens[i + 2][2:]))
                i += 3
            else:
                i += 2
        elif re.fullmatch(r"x\d+", tokens[i]) and i + 1 < len(tokens):
            registers[tokens[i]] = int(tokens[i + 1], 16)
            i += 2
        else:
            i += 1
    return stores, registers


def block(memory, sym, probe, outcome, emitted):
    satp = probe["satp"]
    mode = MODES[satp >> 60]
    lines = [
        f"ctx mode {mode} asid {(satp >> 44) & 0xFFFF} root 0x{satp & ((1 << 44) - 1):x} "
        f"priv {PRIVS[probe['priv']]} sum {probe['sum']} mxr {probe['mxr']}"
    ]
    # page-table words that changed since the last instruction
    for address in range(sym["pt_pool"], sym["pt_pool_end"], 8):
        value = memory.word(address)
        if value != emitted.get(address, 0):
            lines.append(f"mem 0x{address:x} 0x{value:016x}")
            emitted[address] = value
    addrs = " ".join(f"0x{a:x}" for a in probe["addrs"])
    kind = "store" if probe["store"] else "load"
    lines.append(f"insn {kind} fof {probe['fof']} size {probe['size']} addrs {addrs}")
    result, cause, tval, index = outcome
    lines.append(f"expect {result} cause {cause} tval 0x{tval:x} idx {index}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--elf", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    args = parser.parse_args()

    sym = symbols(args.nm, args.elf)
    probes = {sym[name]: name for name in sym if name.startswith("vtest_")}
    probe_base = sym["probe"]
    memory = Memory()

    blocks = []
    emitted = {}
    case = None
    last_seq = 0
    with open(args.log, errors="replace") as log:
        for line in log:
            match = DISASM.match(line)
            if match and int(match.group(1), 16) in probes:
                pc = int(match.group(1), 16)
                probe = {f: memory.word(probe_base + 8 * n) for n, f in enumerate(PROBE_FIELDS)}
                probe["addrs"] = [
                    memory.word(probe_base + 8 * (len(PROBE_FIELDS) + n)) for n in range(probe["count"])
                ]
                if probe["seq"] != last_seq + 1:
                    sys.exit(f"log2case: probe {probe['seq']} follows {last_seq} at 0x{pc:x}")
                last_seq = probe["seq"]
                case = {"pc": pc, "probe": probe, "trap": None, "vl": None, "trim": None}
                continue

            match = COMMIT.match(line)
            if match:
                pc = int(match.group(1), 16)
                stores, registers = commit_fields(match.group(2))
                for address, digits in stores:
                    memory.store(address, digits)
                if case is None:
                    continue
                if case["trap"] and pc == sym["trap_entry"]:
                    cause, tval = case["trap"]
                    vstart = registers.get("x5", 0)
                    outcome = ("trap", cause, tval, vstart)
                    blocks.append(block(memory, sym, case["probe"], outcome, emitted))
                    case = None
                elif case["trim"] and pc == sym["trap_entry"]:
                    cause, tval = case["trim"]
                    outcome = ("trim", cause, tval, case["vl"])
                    blocks.append(block(memory, sym, case["probe"], outcome, emitted))
                    case = None
                elif case["probe"]["fof"] and pc == case["pc"] + 4:
                    case["vl"] = registers["x6"]
                continue

            match = EXCEPTION.match(line)
            if match and case is not None:
                name, epc = match.group(1), int(match.group(2), 16)
                count = case["probe"]["count"]
                if epc == case["pc"]:
                    if name not in CAUSES:
                        sys.exit(f"log2case: unexpected {name} at 0x{epc:x}")
                    case["trap"] = [CAUSES[name], 0]
                elif name in CAUSES and case["vl"] is not None and case["vl"] < count:
                    # the scalar load after a trim shows the fault that trimmed it
                    case["trim"] = [CAUSES[name], 0]
                elif name.endswith("_ecall"):
                    if case["vl"] is not None and case["vl"] < count:
                        sys.exit(f"log2case: probe {case['probe']['seq']} trimmed without a fault")
                    blocks.append(block(memory, sym, case["probe"], ("complete", 0, 0, 0), emitted))
                    case = None
                else:
                    sys.exit(f"log2case: {name} at 0x{epc:x} inside probe {case['probe']['seq']}")
                continue

            match = TVAL.match(line)
            if match and case is not None:
                pending = case["trap"] or case["trim"]
                if pending:
                    pending[1] = int(match.group(1), 16)

    if case is not None or len(blocks) != last_seq or not blocks:
        sys.exit(f"log2case: {len(blocks)} outcomes for {last_seq} probes")
    with open(args.out, "w") as out:
        out.write("\n".join(blocks))
    print(f"log2case: {len(blocks)} instructions written to {args.out}")


if __name__ == "__main__":
    main()
