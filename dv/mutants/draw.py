#!/usr/bin/env python3
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that run.sh plants in a copy of
# rtl/ to show that the named test catches it. None of them is part of the design.
# Rows are only added; a row leaves only if it does not build or its line is gone.
"""
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

EXCLUDED = {"cvt_pkg.sv", "cvt_top.sv", "cvt_ram_1rw.sv", "cvt_ram_1r1w.sv"}
UNIT_TESTS = {
    "cvt_fault_": "fault_unit",
    "cvt_miss_tracker": "miss_tracker",
    "cvt_page_walker": "page_walker",
    "cvt_stlb": "stlb",
}

# load-store unit files, each with its own unit test and no fallback to a top-level one
LSU_EXCLUDED = {"cvt_lsu_pkg.sv", "cvt_lsu_top.sv"}
LSU_UNIT_TESTS = {
    "cvt_lsu_agu": "lsu_agu",
    "cvt_lsu_queue": "lsu_queue",
    "cvt_lsu_store": "lsu_store",
    "cvt_lsu_operand": "lsu_store",
    "cvt_lsu_load": "lsu_load",
    "cvt_lsu_databuf": "lsu_load",
    "cvt_lsu_buf_bank": "lsu_load",
    "cvt_lsu_issue": "lsu_issue",
}

# the translation unit's draw leaves out the load-store unit, which came after it
BLOCKS = {
    "vtlb": ("cvt_*.sv", lambda name: name not in EXCLUDED and not name.startswith("cvt_lsu_"),
             UNIT_TESTS),
    "lsu": ("cvt_lsu_*.sv", lambda name: name not in LSU_EXCLUDED, LSU_UNIT_TESTS),
}

SKIP_START = re.compile(
    r"^\s*(module|input|output|inout|logic|wire|reg|bit|int|parameter|localparam|typedef|"
    r"import|function|task|end|begin|default:|genvar|for\s*\(|always|initial|`|\)|\(|//|/\*|\*)"
)
ASSERTION_START = re.compile(
    r"^\s*(`ifndef\s+SYNTHESIS|//\s*assertions|(\w+\s*:\s*)?(assert|assume|cover)\s+property)"
)
ASSERTION_LINE = re.compile(r"\b(assert|assume|cover)\b|\$error|\$fatal|\|->|\|=>")
CONTROL = re.compile(
    r"\bif\s*\(|\bcase\s*\(|\?|"
    r"\b\w*(valid|ready|busy|pending|state|ack|grant|kill|stall|done|hit|miss|free|full|empty|"
    r"squash|sel|en|req|start|last|first|match|take|fire|win)\w*(\[[^\]]*\])?\s*(<=|=)[^=]|"
    r"==|!="
)
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")
ASSIGN = re.compile(r"(<=|(?<![=!<>])=(?!=))")


def matching_paren(text, open_at):
    depth = 0
    for pos in range(open_at, len(text)):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos
    return -1


def op_invert(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    end = matching_paren(code, start)
    if end < 0:
        return None
    return code[: start + 1] + "!(" + code[start + 1 : end] + ")" + code[end:]


def op_and_or(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    other = "||" if match.group() == "&&" else "&&"
    return code[: match.start()] + other + code[match.end() :]


def op_eq_ne(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    other = "!=" if match.group() == "==" else "=="
    return code[: match.start()] + other + code[match.end() :]


def op_off_by_one(code):
    # constants right of the assignment or inside the condition, never a case label
    anchor = ASSIGN.search(code) or re.search(r"\bif\s*\(", code)
    if not anchor:
        return None
    number = re.compile(r"(\d+)'d(\d+)|(?<![\w'.$])(\d+)(?![\w'.])")
    for match in number.finditer(code, anchor.end()):
        if match.group(1):
            width, value = int(match.group(1)), int(match.group(2)) + 1
            if value >= 1 << width:
                value = int(match.group(2)) - 1
            new = f"{width}'d{value}"
        else:
            new = str(int(match.group(3)) + 1)
        return code[: match.start()] + new + code[match.end() :]
    return None


def op_stuck_bit(code):
    match = re.search(r"1'b[01]|(?<![\w])'[01](?![\w])", code)
    if not match:
        return None
    old = match.group()
    new = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[old]
    return code[: match.start()] + new + code[match.end() :]


def op_drop_term(code):
    for match in reversed(list(re.finditer(r"\s*(&&|\|\|)\s*", code))):
        start = match.end()
        depth = 0
        pos = start
        while pos < len(code):
            char = code[pos]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                if depth == 0:
                    break
                depth -= 1
            elif depth == 0 and (code.startswith("&&", pos) or code.startswith("||", pos)
                                 or char in ";?:,"):
                break
            pos += 1
        if pos > start:
            return code[: match.start()] + code[pos:]
    return None


OPERATORS = [
    ("invert", op_invert),
    ("and_or", op_and_or),
    ("eq_ne", op_eq_ne),
    ("off_by_one", op_off_by_one),
    ("stuck_bit", op_stuck_bit),
    ("drop_term", op_drop_term),
]


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def candidates(rtl_dir, pattern, wanted):
    pools = {"control": [], "data": []}
    for path in sorted(pathlib.Path(rtl_dir).glob(pattern)):
        if not wanted(path.name):
            continue
        in_assertions = False
        reset_indent = None
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            indent = len(text) - len(text.lstrip())
            # reset values and the reset test itself are left alone
            if reset_indent is not None:
                if indent == reset_indent and text.lstrip().startswith("end"):
                    reset_indent = None
                continue
            if RESET_BRANCH.search(text):
                reset_indent = indent if text.rstrip().endswith("begin") else None
                continue
            if re.match(r"^\s*endmodule", text):
                in_assertions = False
                continue
            if ASSERTION_START.match(text):
                in_assertions = True
            code = code_part(text)
            if in_assertions or not code.strip() or code.endswith(","):
                continue
            if re.search(r"\bbegin\s*:", code):
                continue
            if SKIP_START.match(code) and not re.search(r"\bif\s*\(", code):
                continue
            if ASSERTION_LINE.search(code):
                continue
            if not (ASSIGN.search(code) or re.search(r"\bif\s*\(", code)):
                continue
            if not any(operator(code.strip()) for _, operator in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            pools[kind].append(f"{path.as_posix()}:{number}")
    return pools


def random_source(seed, path):
    block = hashlib.sha256(seed.encode()).digest()
    with open(path, "wb") as handle:
        for _ in range(1 << 15):
            handle.write(block)
            block = hashlib.sha256(block).digest()


def shuf(lines, count, source):
    if not lines or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def read_table(path):
    rows = []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="vtlb")
    parser.add_argument("--top-test", default="top")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}

    pattern, wanted, unit_tests = BLOCKS[args.block]
    pools = candidates(args.rtl, pattern, wanted)
    for kind in pools:
        pools[kind] = [c for c in pools[kind] if tuple(c.rsplit(":", 1)) not in taken]

    # half control, the rest data; a short pool is made up from the other
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    source = work / "random_source.bin"
    random_source(args.seed, source)
    control_count = min(args.count // 2, len(pools["control"]))
    data_count = min(args.count - control_count, len(pools["data"]))
    control_count = min(args.count - data_count, len(pools["control"]))
    drawn = [("control", c) for c in shuf(pools["control"], control_count, source)]
    drawn += [("data", c) for c in shuf(pools["data"], data_count, source)]
    if len(drawn) < args.count:
        print(f"draw: only {len(drawn)} candidate lines", file=sys.stderr)

    next_id = 1 + max([int(row["id"].lstrip("m")) for row in rows] or [0])
    new_rows = []
    for kind, candidate in drawn:
        file_name, number = candidate.rsplit(":", 1)
        text = pathlib.Path(file_name).read_text().splitlines()[int(number) - 1]
        old = code_part(text).strip()
        usable = [(name, op(old)) for name, op in OPERATORS if op(old)]
        digest = hashlib.sha256(f"{args.seed}:{candidate}".encode()).digest()
        name, new = usable[digest[0] % len(usable)]
        unit = pathlib.Path(file_name).stem
        test = next((t for prefix, t in unit_tests.items() if unit.startswith(prefix)), None)
        if test is None and args.block != "vtlb":
            sys.exit(f"draw: no unit test for {file_name}")
        test = test or args.top_test
        new_rows.append({
            "id": f"m{next_id:02d}", "file": file_name, "line": number, "kind": kind,
            "operator": name, "old": old, "new": new, "test": test, "waiver": "",
        })
        next_id += 1

    with open(table, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows + new_rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print(f"draw: {len(new_rows)} rows added to {table}")


if __name__ == "__main__":
    main()
