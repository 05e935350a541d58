#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import sys

LOG_UNITS = {"fault": "fault_unit", "trk": "miss_tracker", "walker": "page_walker"}
WALKER_COUNTS = ("walks", "reads", "cas", "lost", "killed", "marks")
BLOCKS = ("Chaco-VTLB", "load-store unit")


def block_of(name):
    return BLOCKS[os.path.basename(name).startswith("cvt_lsu_")]


def read_points(path):
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(f.split("\x02", 1) for f in body.split("\x01") if f)
            yield fields, int(count)


def read_exclusions(path, sources, errors):
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            cells = line.rstrip("\n").split("\t")
            if len(cells) != 6 or not cells[5].strip():
                errors.append(f"exclusions line {number}: needs file, line, kind, point, text and reason")
                continue
            name, lineno, kind, point, text, _ = cells
            lines = sources.get(name)
            if lines is None or not 0 < int(lineno) <= len(lines) or text not in lines[int(lineno) - 1]:
                errors.append(f"exclusions line {number}: {name}:{lineno} no longer reads '{text}'")
                continue
            rules.append({"row": number, "file": name, "line": int(lineno), "kind": kind,
                          "point": point, "used": 0, "hit": 0})
    return rules


def log_counts(log_dir):
    counts = collections.Counter()
    for path in glob.glob(os.path.join(log_dir, "*.log")):
        unit = LOG_UNITS.get(os.path.basename(path).split("_")[0])
        if unit is None:
            continue
        with open(path, encoding="utf-8", errors="replace") as log:
            for line in log:
                if unit == "fault_unit" and line.startswith("coverage:"):
                    for item in line[len("coverage:"):].split(","):
                        match = re.fullmatch(r"\s*(.*\S)\s+(\d+)\s*", item)
                        if match:
                            counts[f"{unit}: {match[1]}"] += int(match[2])
                elif unit == "miss_tracker":
                    match = re.fullmatch(r"\s+cover (.*\S)\s+(\d+)\s*", line)
                    if match:
                        counts[f"{unit}: {match[1]}"] += int(match[2])
                elif unit == "page_walker" and re.match(r"\w+\s+pass\s", line):
                    words = line.split()
                    for key in WALKER_COUNTS:
                        if key in words:
                            counts[f"{unit}: {key}"] += int(words[words.index(key) + 1])
    return counts


def block_counts(log_dir, errors):
    counts = collections.Counter()
    for path in glob.glob(os.path.join(log_dir, "lsu_*.log")):
        with open(path, encoding="utf-8", errors="replace") as log:
            for line in log:
                if not line.startswith("cover"):
                    continue
                match = re.fullmatch(r"cover (\w+) (\d+)\s*", line)
                if match:
                    counts[match[1]] += int(match[2])
                else:
                    errors.append(f"{os.path.basename(path)}: cannot read '{line.strip()}'")
    return counts


def block_plan(text):
    heading = r"^{}\n{}+\n(.*?)(?=^\S[^\n]*\n{}{{3,}}\n|\Z)"
    section = re.search(heading.format("Vector load-store unit", "-", "-"), text, re.S | re.M)
    table = section and re.search(heading.format("Cover points", "~", "~"), section[1], re.S | re.M)
    return re.findall(r"``(\w+)``", table[1]) if table else []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--exclude-cover", required=True)
    args = parser.parse_args()
    errors = []

    # rtl points, merged over instances, builds and tests by source position
    points = {}
    instances = collections.defaultdict(lambda: [0, 0])
    user = collections.Counter()
    for fields, count in read_points(args.data):
        kind = fields.get("t", "")
        if kind == "user":
            user[fields.get("o", "")] += count
            continue
        path = fields.get("f", "")
        if kind not in ("line", "branch") or not re.search(r"(^|/)rtl/[^/]+\.sv$", path):
            continue
        key = ("rtl/" + os.path.basename(path), int(fields["l"]), fields.get("n", ""), kind,
               fields.get("o", ""))
        points[key] = points.get(key, False) or count > 0
        instances[(block_of(path), kind)][0] += count > 0
        instances[(block_of(path), kind)][1] += 1

    sources = {}
    for name in {key[0] for key in points}:
        with open(name, encoding="utf-8") as source:
            sources[name] = source.read().split("\n")
    rules = read_exclusions(args.exclude, sources, errors)

    tally = collections.defaultdict(lambda: [0, 0, 0])
    for key, hit in sorted(points.items()):
        name, line, _, kind, point = key
        rule = next((r for r in rules if r["file"] == name and r["line"] == line
                     and r["kind"] == kind and r["point"] in ("*", point)), None)
        if rule:
            rule["used"] += 1
            rule["hit"] += hit
            tally[(name, kind)][2] += 1
            continue
        tally[(name, kind)][0] += hit
        tally[(name, kind)][1] += 1
    for rule in rules:
        if not rule["used"]:
            errors.append(f"exclusions line {rule['row']}: matches no coverage point")
        if rule["hit"]:
            print(f"note: exclusions line {rule['row']} removes {rule['hit']} point(s) that were hit")

    # figures
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    for block in BLOCKS:
        names = sorted(name for name in sources if block_of(name) == block)
        print(f"{block + ' file':32} {'lines':>16} {'branches':>16} {'excluded':>9}")
        totals = {"line": [0, 0, 0], "branch": [0, 0, 0]}
        for name in names:
            cells = []
            for kind in ("line", "branch"):
                hit, total, excluded = tally[(name, kind)]
                for i, value in enumerate((hit, total, excluded)):
                    totals[kind][i] += value
                cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%")
            excluded = tally[(name, "line")][2] + tally[(name, "branch")][2]
            print(f"{name:32} {cells[0]:>16} {cells[1]:>16} {excluded:9}")
        cells = [f"{totals[k][0]:5}/{totals[k][1]:<5} {percent(*totals[k][:2]):5.1f}%" for k in totals]
        print(f"{'total':32} {cells[0]:>16} {cells[1]:>16} {totals['line'][2] + totals['branch'][2]:9}")
        cells = [f"{instances[(block, k)][0]:5}/{instances[(block, k)][1]:<5} "
                 f"{percent(*instances[(block, k)]):5.1f}%" for k in totals]
        print(f"{'by instance, no exclusions':32} {cells[0]:>16} {cells[1]:>16}")
        print()
        if not names:
            errors.append(f"no rtl coverage points of {block} in the merged data")
        for kind in ("line", "branch"):
            if percent(*totals[kind][:2]) < args.min:
                figure = percent(*totals[kind][:2])
                errors.append(f"{block} {kind} coverage {figure:.1f}% is under {args.min:g}%")

    # cover points named in the test plan
    with open(args.plan, encoding="utf-8") as plan:
        text = plan.read()
    wanted = re.findall(r"``(cov_\w+|(?:fault_unit|miss_tracker|page_walker): [^`]+)``", text)
    counts = log_counts(args.logs)
    missed = 0
    for name in dict.fromkeys(wanted):
        if name.startswith("cov_"):
            found = [v for k, v in user.items() if k == name or k.endswith("." + name)]
            count = sum(found) if found else None
        else:
            count = counts.get(name)
        if not count:
            missed += 1
            state = "not found" if count is None else "not reached"
            errors.append(f"cover point {name} {state}")
    print(f"cover points: {len(dict.fromkeys(wanted)) - missed} of {len(dict.fromkeys(wanted))} reached")
    if not wanted:
        errors.append("the test plan lists no cover points")

    # the block testbench prints every cover point of its own, which includes those that the
    # plan names only as the ends of a range
    planned = block_plan(text)
    counts = block_counts(args.logs, errors)
    names = dict.fromkeys(planned + sorted(counts))
    excluded = {}
    with open(args.exclude_cover, encoding="utf-8") as table:
        for row, text_line in enumerate(table, start=1):
            if text_line.startswith("#") or not text_line.strip():
                continue
            fields = text_line.rstrip("\n").split("\t")
            if len(fields) != 2 or not fields[1].strip():
                errors.append(f"cover exclusions line {row}: not a name and a reason")
                continue
            excluded[fields[0]] = fields[1]
    missed = 0
    for name in names:
        if name in excluded:
            if counts.get(name):
                errors.append(f"load-store unit cover point {name} is excluded but was reached")
            else:
                print(f"excluded: load-store unit cover point {name}: {excluded[name]}")
            continue
        if not counts.get(name):
            missed += 1
            state = "not found" if name not in counts else "not reached"
            errors.append(f"load-store unit cover point {name} {state}")
    print(f"load-store unit cover points: {len(names) - missed - len(excluded)} of "
          f"{len(names) - len(excluded)} reached, {len(excluded)} excluded, "
          f"{len(planned)} named in the test plan")
    for name in excluded:
        if name not in names:
            errors.append(f"cover exclusions: {name} is no load-store unit cover point")
    if not planned:
        errors.append("the test plan lists no cover points of the load-store unit")
    if not counts:
        errors.append("no load-store unit run printed its cover points")

    for error in errors:
        print("FAIL " + error)
    print("coverage: " + ("FAIL" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
