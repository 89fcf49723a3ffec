#!/usr/bin/env python3
# =============================================================================
# mutate.py
# Draws, applies and runs one-line RTL mutants
# =============================================================================
"""Deliberate test bugs: each row of mutants.tsv is a one-line fault applied to a
copy of the RTL, never to the product.

draw UNIT COUNT TEST: draw COUNT new lines of UNIT's files with shuf, half of
them in control logic, pick each one's fault from OPERATORS, append the rows.
run [ID ...]: apply each row to a copy of the tree and run its test there.
"""

import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import parse  # noqa: E402  test list format shared with the runner
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fault operators, tried in order on a drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"<=(?!\s*[^;]*;\s*$)", "<"), (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="), (r"(?<![<>=-])>(?![>=])", ">="),
    (r"&&", "||"), (r"\|\|", "&&"), (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
    (r"\+ 1'b1", "- 1'b1"), (r"\+ 1", "- 1"), (r"- 1", "+ 1"), (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"), (r"!(?!=)", ""), (r"~", ""), (r"<<", ">>"), (r">>>", ">>"),
    (r"\^", "&"), (r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|ptr|pointer|count|full|empty|enable|open|close|done|"
    r"last|first|flag|lock|up|skip|pending|busy|start|stop)\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|parameter|"
                  r"typedef|end|begin|else\s*begin|default|`|assert|cover|\)|\(|\.[a-z_]+\s*\()")


def unit_files(unit):
    folder = os.path.join(ROOT, "rtl")
    return sorted(os.path.join("rtl", name) for name in os.listdir(folder)
                  if re.fullmatch(rf"ftr_{unit}(_\w+)?\.sv", name) and not name.endswith("_if.sv"))


def candidates(unit):
    rows = []
    for path in unit_files(unit):
        for number, text in enumerate(open(os.path.join(ROOT, path)), 1):
            if SKIP.match(text) or not text.strip():
                continue
            body = text.split("//", 1)[0]
            for pattern, replacement in OPERATORS:
                if re.search(pattern, body):
                    kind = "control" if CONTROL_WORDS.search(body) else "data"
                    rows.append((path, number, kind))
                    break
    return rows


def fault(text):
    body, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, body):
            changed = re.sub(pattern, replacement, body, count=1)
            return changed + ("//" + comment if comment else "")
    return None


def shuf(lines, count):
    if count <= 0 or not lines:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader((l for l in handle if not l.startswith("#")),
                                              delimiter="\t")]


def save(rows):
    with open(TABLE, "w") as handle:
        handle.write("# mutants.tsv: deliberate test bugs, one-line RTL faults applied to a copy of "
                     "the tree by dv/mutants/mutate.py\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(unit, count, test):
    rows = load()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
    picked = []
    for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
        keys = [f"{p}:{n}" for p, n, k in pool if k == kind]
        picked += [(key, kind) for key in shuf(keys, share)]
    number = max([int(r["id"][1:]) for r in rows] + [0])
    for key, kind in picked:
        path, line = key.rsplit(":", 1)
        old = open(os.path.join(ROOT, path)).read().splitlines()[int(line) - 1]
        number += 1
        rows.append(dict(id=f"M{number:02d}", unit=unit, file=path, line=line, kind=kind,
                         old=old.strip(), new=fault(old).strip(), test=test))
    save(rows)


KNOWN = os.path.join(ROOT, "dv", "mutants", "survivors.txt")


def known_survivors():
    if not os.path.exists(KNOWN):
        return {}
    rows = {}
    for line in open(KNOWN):
        line = line.strip()
        if line and not line.startswith("#"):
            ident, _, reason = line.partition(" ")
            rows[ident] = reason.strip()
    return rows


def trial(row):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for part in ("rtl", "dv", "tools", "formal", "cov", "syn", "Makefile"):
        source = os.path.join(ROOT, part)
        target = os.path.join(work, part)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, target)
    path = os.path.join(work, row["file"])
    lines = open(path).read().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return "GONE"
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    open(path, "w").writelines(lines)

    names = row["test"].split("+")
    tests = [t for t in parse(os.path.join(work, "dv", "tests.list")) if t["name"] in names]
    for test in tests:
        built = subprocess.run(["make", "-s", "build-one", f"TOP={test['top']}",
                                f"FLIST={test['flist']}"],
                               cwd=work, capture_output=True, text=True)
        if built.returncode != 0:
            return "NOBUILD"
    if not tests:
        return "NOTEST"
    for name in names:
        result = subprocess.run(
            [sys.executable, "dv/run_tests.py", "--list", "dv/tests.list", "--build",
             "build/tests", "--only", name, "--timeout", "900", "--jobs", "1"],
            cwd=work, capture_output=True, text=True)
        if result.returncode != 0 and "wall-clock" not in result.stdout:
            return "KILLED"
    return "SURVIVED"


def run(ids):
    rows = [r for r in load() if not ids or r["id"] in ids]
    known = known_survivors()
    killed = failed = listed = 0
    with concurrent.futures.ThreadPoolExecutor(4) as pool:
        for row, verdict in zip(rows, pool.map(trial, rows)):
            note = ""
            if verdict == "KILLED":
                killed += 1
            elif verdict == "SURVIVED" and row["id"] in known:
                listed += 1
                note = "  (known: " + known[row["id"]] + ")"
            else:
                failed += 1
            print(f"{verdict:8s} {row['id']} {row['file']}:{row['line']} by {row['test']}{note}",
                  flush=True)
    print(f"mutants: {killed} killed, {listed} known survivors, {failed} not killed")
    print(f"{killed + listed} passed, {failed} failed")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    else:
        sys.exit(__doc__)
