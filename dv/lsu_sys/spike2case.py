#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys

DISASM = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x[0-9a-f]+\)\s")
COMMIT = re.compile(r"^core\s+\d+: \d 0x([0-9a-f]+) \(0x[0-9a-f]+\)(.*)$")
STORE = re.compile(r"mem 0x([0-9a-f]+) 0x([0-9a-f]+)")
PROBE_FIELDS = [
    "seq", "satp", "region_va", "region_pages", "deny0", "deny0_bytes", "deny1", "deny1_bytes", "kind", "form", "store", "fof", "nf", "eew", "idx_eew", "emul",
    "idx_emul", "masked", "evl", "vstart", "base", "stride", "trapped", "cause", "tval", "trap_vstart", "vl",
]
INSN_FIELDS = PROBE_FIELDS[8:22]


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

    def hex(self, address, count=64):
        return "".join(f"{self.bytes.get(address + i, 0):02x}" for i in range(count))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--elf", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    args = parser.parse_args()

    sym = symbols(args.nm, args.elf)
    memory = Memory()
    lines = []
    cases = 0
    region_bytes = 0
    done = False

    with open(args.log, errors="replace") as log:
        for line in log:
            match = COMMIT.match(line)
            if match:
                # the probe's own accesses are translated, so its addresses are virtual
                if int(match.group(1), 16) != sym["probe_slot"]:
                    for address, digits in STORE.findall(match.group(2)):
                        memory.store(int(address, 16), digits)
                continue
            match = DISASM.match(line)
            if not match:
                continue
            pc = int(match.group(1), 16)
            if pc == sym["probe_done"]:
                probe = {f: memory.word(sym["probe"] + 8 * n) for n, f in enumerate(PROBE_FIELDS)}
                if probe["seq"] != cases + 1:
                    sys.exit(f"spike2case: probe {probe['seq']} after {cases}")
                if cases == 0:
                    satp = probe["satp"]
                    lines.append(f"ctx sv39 asid {(satp >> 44) & 0xFFFF} root 0x{satp & ((1 << 44) - 1):x}")
                    lines.append(f"region 0x{probe['region_va']:x} {probe['region_pages']}")
                    for n in range(2):
                        lines.append(f"deny 0x{probe[f'deny{n}']:x} {probe[f'deny{n}_bytes']}")
                    for address in range(sym["pt_pool"], sym["pt_pool_end"], 8):
                        value = memory.word(address)
                        if value:
                            lines.append(f"pte 0x{address:x} 0x{value:x}")
                    region_bytes = 4096 * probe["region_pages"]
                    for address in range(sym["scratch"], sym["scratch"] + region_bytes, 64):
                        lines.append(f"data 0x{address:x} {memory.hex(address)}")
                lines.append("insn " + " ".join(f"{f} 0x{probe[f]:x}" for f in INSN_FIELDS))
                lines.append(f"mask {memory.hex(sym['ops'])}")
                for row in range(8):
                    lines.append(f"index {row} {memory.hex(sym['ops'] + 64 + 64 * row)}")
                for row in range(8):
                    lines.append(f"source {row} {memory.hex(sym['ops'] + 576 + 64 * row)}")
                lines.append(
                    f"spike trapped {probe['trapped']} cause {probe['cause']} tval 0x{probe['tval']:x} "
                    f"vstart {probe['trap_vstart']} vl {probe['vl']}"
                )
                for row in range(8):
                    lines.append(f"result {row} {memory.hex(sym['result'] + 64 * row)}")
                cases += 1
            elif pc == sym["dump_done"]:
                copy = sym["scratch"] + region_bytes
                for offset in range(0, region_bytes, 64):
                    lines.append(f"final 0x{sym['scratch'] + offset:x} {memory.hex(copy + offset)}")
                done = True

    if not cases or not done:
        sys.exit(f"spike2case: {cases} cases, final dump {'seen' if done else 'missing'}")
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"spike2case: {cases} instructions written to {args.out}")


if __name__ == "__main__":
    main()
