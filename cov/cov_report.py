#!/usr/bin/env python3
# =============================================================================
# cov_report.py
# Merges coverage and checks it per RTL file
# =============================================================================

import argparse
import fnmatch
import json
import os
import re
import subprocess
import sys

ROOT = os.getcwd()

# Verilator files the arms of if and case chains as line points, so they are counted here as well.
ARMS = ("if", "elsif", "else", "case")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

def relative(path):
    return os.path.relpath(os.path.normpath(os.path.join(ROOT, path)), ROOT)


def read_flist(path, seen=None):
    seen = [] if seen is None else seen
    base = os.path.dirname(path)
    for line in open(path):
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-F") or line.startswith("-f"):
            read_flist(os.path.join(base, line[2:].strip()), seen)
        elif not line.startswith(("-", "+")):
            name = relative(os.path.join(base, line))
            if name not in seen:
                seen.append(name)
    return seen


def read_exclusions(path):
    rules = []
    for number, line in enumerate(open(path), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split(None, 2)
        if len(words) < 3:
            sys.exit(f"{path}:{number}: an exclusion needs a path, a place and a reason")
        rules.append(dict(pattern=words[0], place=words[1], reason=words[2],
                          where=f"{path}:{number}", used=False, lines={}))
    return rules


def functions(path):
    """Yields (name, first line, last line, returns) for each function of a file."""
    lines = open(path, errors="replace").read().splitlines()
    start = None
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0]
        match = re.search(r"\bfunction\b.*?(?<![$\w])([A-Za-z_]\w*)\s*\(", code)
        if start is None and match:
            start, name, returns, last_return = number, match.group(1), 0, None
        if start is None:
            continue
        if re.search(r"\breturn\b", code):
            returns += 1
            last_return = number
        elif code.strip() and not re.search(r"\b(end|endfunction)\b", code):
            last_return = None
        if re.search(r"\bendfunction\b", code):
            yield name, start, number, returns > 1 or (returns == 1 and last_return is None)
            start = None


def place_lines(rule, path):
    """Lines of a file that a rule excludes, or None for the whole file."""
    place = rule["place"]
    if place == "all":
        return None
    if path in rule["lines"]:
        return rule["lines"][path]
    lines = set()
    if place.startswith("/") and place.endswith("/") and len(place) > 1:
        pattern = re.compile(place[1:-1])
        for number, text in enumerate(open(path, errors="replace"), 1):
            if pattern.search(text):
                lines.add(number)
    elif place.startswith("function:"):
        for name, first, last, _ in functions(path):
            if name == place[len("function:"):]:
                lines.update(range(first, last + 1))
    elif place == "early-return":
        for _, first, last, early in functions(path):
            if early:
                lines.update(range(first, last + 1))
    else:
        for part in place.split(","):
            first, _, last = part.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    rule["lines"][path] = lines
    return lines


def excluded(rules, path, line):
    for rule in rules:
        if fnmatch.fnmatch(path, rule["pattern"]):
            lines = place_lines(rule, path)
            if lines is None or line in lines:
                rule["used"] = True
                return True
    return False


def has_logic(path):
    text = re.sub(r"//.*", "", open(path, errors="replace").read())
    return re.search(r"\b(always\w*|initial|function|task)\b", text) is not None


def read_points(path):
    """Yields (fields, count) for each point of a coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in open(path, errors="replace"):
        match = pattern.match(line.rstrip("\n"))
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        yield fields, int(match.group(2))


def span_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_cover_points(path, names):
    """Rows of the plan's cover point table as (description, tests named in it)."""
    rows, row, inside = [], None, False
    lines = open(path).read().splitlines()
    for number, line in enumerate(lines):
        if line.strip() == "Cover points" and number + 1 < len(lines) \
                and set(lines[number + 1].strip()) <= set("-=~^") and lines[number + 1].strip():
            inside = True
            continue
        if not inside:
            continue
        if line and not line[0].isspace() and number + 1 < len(lines) \
                and lines[number + 1].strip() and set(lines[number + 1].strip()) <= set("-=~^"):
            break
        stripped = line.strip()
        if stripped.startswith("* - "):
            row = [stripped[4:]]
            rows.append(row)
        elif stripped.startswith("- ") and row is not None:
            row.append(stripped[2:])
        elif stripped and row is not None and not stripped.startswith(":"):
            row[-1] += " " + stripped
    points = []
    for row in rows[1:]:
        words = re.split(r"[,\s]+", row[-1]) if len(row) > 1 else []
        points.append((row[0], [w for w in words if w in names]))
    return points


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{hit:5d}/{total:<5d} {percent(hit, total):6.1f}%" if total else f"{'-':>18s}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    options = parser.parse_args()
    problems = []

    results = json.load(open(os.path.join(options.build, "results.json")))["tests"]
    data = [r["data"] for r in results if r["passed"] and not r.get("simulator_only")
            and os.path.exists(r["data"])]
    if not data:
        sys.exit("coverage: no passing test left coverage data")

    # merge
    merged = os.path.join(options.build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(options.build, "merged.info"),
                    merged], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(options.build, "annotate"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    # lines and branches of rtl/ only
    rules = read_exclusions(options.exclusions)
    shipped = [f for f in read_flist(options.rtl) if f.startswith("rtl/")]
    lines, branches, users = {}, {}, {}
    for fields, count in read_points(merged):
        path = relative(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind == "user":
            name = fields.get("h", "") + " " + fields.get("o", "")
            users[name] = users.get(name, 0) + count
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if excluded(rules, path, int(fields.get("l", "0"))):
            continue
        for line in span_lines(fields.get("S", fields.get("l", ""))):
            if not excluded(rules, path, line):
                key = (path, line)
                lines[key] = max(lines.get(key, 0), count)
        if kind == "branch" or fields.get("o") in ARMS:
            key = (path, fields.get("l"), fields.get("n"), fields.get("o"), fields.get("S"))
            branches[key] = max(branches.get(key, 0), count)

    files = sorted(set(p for p, _ in lines) | set(p for p, *_ in branches))
    built = set()
    for flist in {r["flist"] for r in results if r["passed"]}:
        built.update(read_flist(flist))
    whole = [r["pattern"] for r in rules if r["place"] == "all"]
    unseen = [f for f in shipped if f not in files
              and not any(fnmatch.fnmatch(f, pattern) for pattern in whole)]
    empty = [f for f in unseen if not has_logic(f)]
    missing = [f for f in unseen if has_logic(f)]

    # per file
    print(f"\n{'RTL file':40s} {'lines':>18s} {'branches':>18s}")
    totals = [0, 0, 0, 0]
    for path in files:
        line_hits = [c for (p, _), c in lines.items() if p == path]
        branch_hits = [c for (p, *_), c in branches.items() if p == path]
        row = [sum(1 for c in line_hits if c), len(line_hits),
               sum(1 for c in branch_hits if c), len(branch_hits)]
        totals = [a + b for a, b in zip(totals, row)]
        low = [name for name, hit, total in (("lines", row[0], row[1]),
                                             ("branches", row[2], row[3]))
               if percent(hit, total) < options.min]
        if low:
            problems.append(f"{path}: {' and '.join(low)} below {options.min:g}%")
        print(f"{path:40s} {figure(row[0], row[1])} {figure(row[2], row[3])}"
              f"{'  low' if low else ''}")
    for path in missing:
        state = "never instantiated" if path in built else "not built"
        print(f"{path:40s} {state:>37s}")
        problems.append(f"{path}: {state} by a passing test")
    print(f"{'total':40s} {figure(totals[0], totals[1])} {figure(totals[2], totals[3])}")
    if empty:
        print(f"\nno procedural code, so no points: {', '.join(empty)}")
    for name, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        if percent(hit, total) < options.min:
            problems.append(f"total {name} coverage {percent(hit, total):.1f}% below {options.min:g}%")

    # user cover points
    if users:
        print(f"\nuser cover points: {sum(1 for c in users.values() if c)}/{len(users)} reached")
        for name, count in sorted(users.items()):
            if not count:
                print(f"  not reached: {name}")
                problems.append(f"cover point not reached: {name}")

    # cover points of the test plan
    names = {r["name"] for r in results}
    with open(options.list) as listed:
        names |= {line.split()[0] for line in listed if line.strip() and not line.startswith("#")}
    passed = {r["name"] for r in results if r["passed"]}
    if not os.path.exists(options.plan):
        problems.append(f"{options.plan}: test plan not found, cover points unchecked")
    else:
        points = read_cover_points(options.plan, names)
        if not points:
            problems.append(f"{options.plan}: no cover point table found")
        # A point whose missing tests all have the status known is listed with them in
        # doc/known_issues.rst, so it is printed but fails the target no more than they do.
        status = {r["name"]: r["status"] for r in results}
        known_points = 0
        print(f"\n{'test plan cover point':64s} reached")
        for text, tests in points:
            short = [t for t in tests if t not in passed]
            reached = bool(tests) and not short
            known = bool(short) and all(status.get(t) == "known" for t in short)
            if reached:
                note = "yes"
            elif not tests:
                note = "no test in the list"
            else:
                note = ("known: " if known else "no: ") + ", ".join(short)
            print(f"{text[:64]:64s} {note}")
            if known:
                known_points += 1
            elif not reached:
                problems.append(f"cover point not reached: {text}")
        if known_points:
            print(f"note: {known_points} of {len(points)} cover points are reached only by known "
                  f"failing tests")

    for rule in rules:
        if not rule["used"]:
            print(f"note: {rule['where']}: exclusion matches no point")

    simulator_only = [r["name"] for r in results if r.get("simulator_only")]
    if simulator_only:
        print("note: not run under Verilator, so not counted in lines and branches, and taken as "
              "reached from their simulator runs: " + ", ".join(simulator_only))
    failed = [r["name"] for r in results if not r["passed"] and r["status"] == "req"]
    known = [r["name"] for r in results if not r["passed"] and r["status"] == "known"]
    if known:
        print("note: known failing tests not counted: " + ", ".join(known))
    if failed:
        problems.append("failing tests not counted: " + ", ".join(failed))
    # holes
    holes = os.path.join(options.build, "holes.txt")
    with open(holes, "w") as out:
        for path in files:
            source = open(path, errors="replace").read().splitlines()
            missed = sorted({line for (p, line), c in lines.items() if p == path and not c}
                            | {int(k[1]) for k, c in branches.items() if k[0] == path and not c})
            for line in missed:
                kinds = sorted(k[3] for k, c in branches.items()
                               if k[0] == path and int(k[1]) == line and not c)
                text = source[line - 1].strip() if line <= len(source) else ""
                out.write(f"{path}:{line}: {'/'.join(kinds) or 'line'}: {text}\n")
    print(f"\nunreached lines and branches: {holes}")

    print()
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: {'FAIL' if problems else 'PASS'} ({len(data)} runs merged into {merged})")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
