#!/usr/bin/env python3
# =============================================================================
# mutate.py
# Draws, applies and runs one-line RTL mutants
# =============================================================================
"""Deliberate test bugs: each row of mutants.tsv is a one-line fault applied to a
copy of the RTL, never to the product.

draw UNIT COUNT TEST [BASE]: draw COUNT new lines of UNIT's files with shuf,
half of them in control logic, pick each one's fault from OPERATORS, append the
rows. With BASE (a commit) only lines added since BASE are drawn.
gain BASE: per unit, the candidate lines added since BASE and the rows that a
later draw gives it, one per ROW_LINES added lines, rounded up.
run [ID ...]: apply each row to a copy of the tree and run its test there. A
survivor listed in equivalent.tsv is then proved equivalent to the original.
prove [ID ...]: only the equivalence proofs of equivalent.tsv.
check: where each row's line is now, or GONE when it can no longer be found.
"""

import concurrent.futures
import csv
import difflib
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import parse  # noqa: E402  test list format shared with the runner
from jobs import Slots, cores  # noqa: E402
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


# candidate lines per row of the first draw: 30 rows over 1,517 lines
ROW_LINES = 50


def added_lines(path, base):
    """Line numbers of the current file that are not in its version at commit base."""
    current = open(os.path.join(ROOT, path)).read().splitlines()
    shown = subprocess.run(["git", "show", f"{base}:{path}"], cwd=ROOT, capture_output=True,
                           text=True)
    if shown.returncode != 0:
        return set(range(1, len(current) + 1))
    matcher = difflib.SequenceMatcher(None, shown.stdout.splitlines(), current, autojunk=False)
    kept = set()
    for _, start, size in matcher.get_matching_blocks():
        kept.update(range(start + 1, start + size + 1))
    return set(range(1, len(current) + 1)) - kept


def new_candidates(unit, base):
    added = {path: added_lines(path, base) for path in unit_files(unit)}
    return [c for c in candidates(unit) if c[1] in added[c[0]]]


def gain(base):
    units = sorted({r["unit"] for r in load()})
    print(f"{'unit':10s} {'lines':>6s} {'added':>6s} {'rows':>5s}")
    for unit in units:
        added = len(new_candidates(unit, base))
        print(f"{unit:10s} {len(candidates(unit)):6d} {added:6d} {-(-added // ROW_LINES):5d}")


def draw(unit, count, test, base=None):
    rows = load()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = new_candidates(unit, base) if base else candidates(unit)
    pool = [c for c in pool if (c[0], str(c[1])) not in taken]
    # Half control, and where one kind runs short the other fills its share.
    keys = {kind: [f"{p}:{n}" for p, n, k in pool if k == kind] for kind in ("control", "data")}
    control = shuf(keys["control"], (count + 1) // 2)
    data = shuf(keys["data"], count - len(control))
    if len(control) + len(data) < count:
        rest = [key for key in keys["control"] if key not in control]
        control += shuf(rest, count - len(control) - len(data))
    picked = [(key, "control") for key in control] + [(key, "data") for key in data]
    number = max([int(r["id"][1:]) for r in rows] + [0])
    for key, kind in picked:
        path, line = key.rsplit(":", 1)
        old = open(os.path.join(ROOT, path)).read().splitlines()[int(line) - 1]
        number += 1
        rows.append(dict(id=f"M{number:02d}", unit=unit, file=path, line=line, kind=kind,
                         old=old.strip(), new=fault(old).strip(), test=test))
    save(rows)


KNOWN = os.path.join(ROOT, "dv", "mutants", "survivors.txt")


def listed_rows(path):
    """Rows of an id-then-reason list such as survivors.txt or open.txt."""
    if not os.path.exists(path):
        return {}
    rows = {}
    for line in open(path):
        line = line.strip()
        if line and not line.startswith("#"):
            ident, _, reason = line.partition(" ")
            rows[ident] = reason.strip()
    return rows


def known_survivors():
    return listed_rows(KNOWN)


def drawn_text(row):
    """The row's file as it was when the row was drawn, from the first commit of the table that
    holds the row, or None outside a clone."""
    key = "\t".join([row["id"], row["unit"], row["file"], row["line"]]) + "\t"
    try:
        commits = subprocess.run(["git", "log", "--reverse", "--format=%H", "-S", key, "--",
                                  os.path.relpath(TABLE, ROOT)], cwd=ROOT, capture_output=True,
                                 text=True, check=True).stdout.split()
        if not commits:
            return None
        return subprocess.run(["git", "show", f"{commits[0]}:{row['file']}"], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None


def locate(lines, row):
    """Index of the row's line: its own line number, or else where the drawn line went through
    the edits since the draw, or else, outside a clone, the one line with the same text. None
    when the line is gone or cannot be told apart."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    drawn = drawn_text(row)
    if drawn is not None:
        matcher = difflib.SequenceMatcher(None, drawn.splitlines(), [l.rstrip("\n") for l in lines],
                                          autojunk=False)
        # A line whose text occurs elsewhere too must have kept the lines on both sides of it,
        # or it now sits in other code.
        unique = sum(1 for text in lines if text.strip() == row["old"]) == 1
        for old_start, new_start, size in matcher.get_matching_blocks():
            inside = old_start <= number < old_start + size
            kept = old_start < number < old_start + size - 1
            if inside and (kept or unique):
                moved = new_start + number - old_start
                return moved if lines[moved].strip() == row["old"] else None
        return None
    same = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    return same[0] if len(same) == 1 else None


def apply(path, row):
    if not os.path.exists(path):
        return False
    lines = open(path).read().splitlines(keepends=True)
    number = locate(lines, row)
    if number is None:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    open(path, "w").writelines(lines)
    return True


def killed(log):
    """A test kills a mutant only by failing at run time: its FAIL line, the cycle watchdog's
    FAIL line, or a simulator error report stamped with a simulation time."""
    lines = log.splitlines()
    for number, line in enumerate(lines):
        if line.startswith("FAIL "):
            return True
        if line.startswith("ERROR:") and number + 1 < len(lines) and "Time:" in lines[number + 1]:
            return True
    return False


# Stimulus written before the runs (make ted-ndv-gen load-cases), the same for every mutant
GENERATED = [os.path.join("build", "model", "ted"), os.path.join("build", "cases")]


def prepare(row):
    """Copies the tree, applies the row and elaborates its tests, or gives the verdict that
    stops the row."""
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for part in ("rtl", "dv", "tools", "formal", "cov", "syn", "Makefile"):
        source = os.path.join(ROOT, part)
        target = os.path.join(work, part)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, target)
    if not apply(os.path.join(work, row["file"]), row):
        return "GONE", ""
    for folder in GENERATED:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))

    names = row["test"].split("+")
    tests = [t for t in parse(os.path.join(work, "dv", "tests.list")) if t["name"] in names]
    for test in tests:
        built = subprocess.run(["make", "-s", "build-one", f"TOP={test['top']}",
                                f"FLIST={test['flist']}"],
                               cwd=work, capture_output=True, text=True)
        if built.returncode != 0:
            return "NOBUILD", test["name"]
    if not tests:
        return "NOTEST", ""
    return None


def trial(row, slots, together=False):
    with slots.slot():
        stopped = prepare(row)
    if stopped:
        return stopped
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    names = row["test"].split("+")

    def verdict(name):
        with slots.slot():
            result = subprocess.run(
                [sys.executable, "dv/run_tests.py", "--list", "dv/tests.list", "--build",
                 "build/tests", "--only", name, "--timeout", "1800", "--jobs", "1"],
                cwd=work, capture_output=True, text=True)
        if result.returncode == 0:
            return None
        if "wall-clock" in result.stdout:
            return "TIMEOUT"
        log = os.path.join(work, "build", "tests", name, "sim.log")
        if os.path.exists(log) and killed(open(log, errors="replace").read()):
            return "KILLED"
        return "ERROR"

    # A row that is expected to survive runs every test anyway, so its tests run side by side.
    # Any other row stops at its first failing test.
    if together:
        with concurrent.futures.ThreadPoolExecutor(len(names)) as pool:
            verdicts = list(pool.map(verdict, names))
    else:
        verdicts = []
        for name in names:
            verdicts.append(verdict(name))
            if verdicts[-1]:
                break
    for name, result in zip(names, verdicts):
        if result:
            return result, name
    return "SURVIVED", ""


# -----------------------------------------------------------------------------
# Equivalence proofs
# -----------------------------------------------------------------------------

EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
PROOF_TIMEOUT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "2400"))
EQY_JOBS = 2


def equivalent_rows():
    if not os.path.exists(EQUIVALENT):
        return {}
    rows = {}
    for line in open(EQUIVALENT):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 4:
            sys.exit(f"{EQUIVALENT}: needs id, top, kept modules and parameter sets: "
                     f"{line.strip()}")
        rows[words[0]] = dict(top=words[1], kept=[m for m in words[2].split(",") if m != "-"],
                              params=words[3:])
    return rows


def eqy_script(tree, top, params, kept):
    # Out-of-range selects of a mutant are read as undefined bits, as the simulator reads them.
    overrides = " ".join(f"-G {p}" for p in params.split(",") if p != "-")
    boxes = " ".join(f"--blackboxed-module {m}" for m in kept)
    return (f"read_slang --allow-toplevel-iface-ports -Wno-range-oob -Wno-index-oob {boxes} "
            f"-F {os.path.join(tree, 'rtl', 'ftr_top.f')} --top {top} {overrides}\n"
            f"prep -top {top}\n")


def netlist(tree, top, params, kept, path):
    """The design as the proof reads it, written out by yosys, or None where it does not build."""
    with open(path + ".ys", "w") as out:
        out.write(eqy_script(tree, top, params, kept) + f"opt_clean -purge\nwrite_rtlil {path}.il\n")
    if subprocess.run(["yosys", "-q", "-s", path + ".ys"], capture_output=True).returncode:
        return None
    return open(path + ".il").read()


def prove(row, spec, slots):
    """Proves the mutant equal to the original for every parameter set, or gives the reason."""
    work = os.path.join(ROOT, "build", "mutants", row["id"] + "_eqy")
    shutil.rmtree(work, ignore_errors=True)
    gate = os.path.join(work, "gate")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(gate, "rtl"))
    if not apply(os.path.join(gate, row["file"]), row):
        return False, "line gone"

    # A kept module is read as the same black box on both sides, so its body is not compared.
    # Only a module that the mutant leaves alone may be kept.
    mutated = open(os.path.join(ROOT, row["file"])).read()
    for module in spec["kept"]:
        if re.search(rf"^\s*module\s+{module}\b", mutated, re.M):
            return False, f"{module} holds the mutant line and can't be kept as a black box"

    unchanged = []

    def prove_set(index, params):
        name = f"set{index}"

        # A mutant that leaves the netlist as it was, source locations aside, is equal by
        # construction and needs no partitioned proof. The gate netlist must hold the mutated file,
        # or the top does not reach the mutant and no proof of it would mean anything.
        with slots.slot():
            gold_netlist = netlist(ROOT, spec["top"], params, spec["kept"],
                                   os.path.join(work, name + "_gold"))
            gate_netlist = netlist(gate, spec["top"], params, spec["kept"],
                                   os.path.join(work, name + "_gate"))
        if gate_netlist is not None and f"{row['file']}:" not in gate_netlist:
            return f"{params}: {spec['top']} does not hold {row['file']}"
        located = re.compile(r"(?m)^\s*attribute \\src .*\n")
        if gold_netlist is not None and gate_netlist is not None \
                and located.sub("", gold_netlist) == located.sub("", gate_netlist):
            unchanged.append(params)
            return None

        with open(os.path.join(work, name + ".eqy"), "w") as out:
            out.write("[gold]\n" + eqy_script(ROOT, spec["top"], params, spec["kept"]) + "\n")
            out.write("[gate]\n" + eqy_script(gate, spec["top"], params, spec["kept"]) + "\n")
            out.write("[strategy sat]\nuse sat\ndepth 5\n\n")
            out.write("[strategy sby]\nuse sby\ndepth 8\nengine smtbmc bitwuzla\n")
        try:
            with slots.slot(EQY_JOBS):
                result = subprocess.run(["eqy", "-f", "-j", str(EQY_JOBS), name + ".eqy"],
                                        cwd=work, capture_output=True, text=True,
                                        timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            return f"{params}: no answer in {PROOF_TIMEOUT} s"
        with open(os.path.join(work, name + ".log"), "w") as out:
            out.write(result.stdout + result.stderr)
        if result.returncode != 0 or "DONE (PASS" not in result.stdout:
            return f"{params}: not proved (see {os.path.join(work, name + '.log')})"
        return None

    # parameter sets side by side, each in job slots for its two cores
    with concurrent.futures.ThreadPoolExecutor(len(spec["params"])) as sets:
        failures = [f for f in sets.map(prove_set, range(len(spec["params"])), spec["params"]) if f]
    if failures:
        return False, "; ".join(failures)
    return True, "proved equivalent for " + " ".join(
        p + (" (same netlist)" if p in unchanged else "") for p in spec["params"])


JOBS = int(os.environ.get("MUTANT_JOBS", cores()))
WAIVER_LIMIT = 2


OPEN = os.path.join(ROOT, "dv", "mutants", "open.txt")


def open_survivors():
    """Survivors not yet killed or proved, listed in doc/known_issues.rst. Unlike a waiver, an
    open row is a test or proof still owed."""
    return listed_rows(OPEN)


def judge(row, slots):
    proofs = equivalent_rows()
    owed = open_survivors()
    # An open row's proof is known not to finish within its limit, so it is run by
    # `mutate.py prove` alone rather than in every run.
    proving = row["id"] in proofs and row["id"] not in owed
    expected = proving or row["id"] in known_survivors() or row["id"] in owed

    # The proof of an expected survivor starts beside its trial, and counts only if the row
    # survives its tests.
    with concurrent.futures.ThreadPoolExecutor(1) as side:
        proof = side.submit(prove, row, proofs[row["id"]], slots) if proving else None
        verdict, note = trial(row, slots, together=expected)
        if verdict == "SURVIVED" and proof:
            proved, note = proof.result()
            verdict = "EQUIV" if proved else "UNPROVED"
    return verdict, note


def run(ids):
    missing = [f for f in GENERATED if not os.path.isdir(os.path.join(ROOT, f))]
    if missing:
        print(f"mutants: generated stimulus missing ({', '.join(missing)}), "
              "run make ted-ndv-gen load-cases")
        return 1
    rows = [r for r in load() if not ids or r["id"] in ids]
    known = known_survivors()
    owed = open_survivors()
    killed = failed = listed = equal = pending = 0
    # Rows with a proof start first, largest top first, because a proof outlasts most test runs and
    # the sets of the ftr_interp proof are the longest jobs of the target.
    proofs = equivalent_rows()

    def order(row):
        if row["id"] not in proofs:
            return 0
        return -os.path.getsize(os.path.join(ROOT, "rtl", proofs[row["id"]]["top"] + ".sv"))

    # A thread per row, because a row waits on its proof with no slot held. The slots bound the
    # jobs that run.
    slots = Slots(JOBS)
    with concurrent.futures.ThreadPoolExecutor(max(len(rows), 1)) as pool:
        started = {row["id"]: pool.submit(judge, row, slots)
                   for row in sorted(rows, key=order)}
        for row in rows:
            verdict, note = started[row["id"]].result()
            if verdict == "KILLED":
                killed += 1
            elif verdict == "EQUIV":
                equal += 1
            elif verdict == "SURVIVED" and row["id"] in known:
                listed += 1
                note = "known: " + known[row["id"]]
            elif verdict in ("SURVIVED", "UNPROVED") and row["id"] in owed:
                pending += 1
                verdict = "OPEN"
                note = "open: " + owed[row["id"]]
            else:
                failed += 1
            print(f"{verdict:8s} {row['id']} {row['file']}:{row['line']}"
                  f"{'  (' + note + ')' if note else ''}", flush=True)
    if len(known) > WAIVER_LIMIT:
        print(f"mutants: {len(known)} waived survivors listed, at most {WAIVER_LIMIT} allowed")
        failed += 1
    print(f"mutants: {killed} killed, {equal} proved equivalent, {listed} waived, "
          f"{failed} not killed")
    if pending:
        print(f"mutants: {pending} open survivors, each owed a test or a proof "
              "(dv/mutants/open.txt, doc/known_issues.rst)")
    print(f"{killed + equal + listed} passed, {failed} failed")
    return 1 if failed or not rows else 0


def prove_only(ids):
    proofs = equivalent_rows()
    rows = [r for r in load() if r["id"] in proofs and (not ids or r["id"] in ids)]
    failed = 0
    slots = Slots(cores())
    for row in rows:
        proved, note = prove(row, proofs[row["id"]], slots)
        failed += not proved
        print(f"{'EQUIV' if proved else 'UNPROVED':8s} {row['id']} {row['file']}:{row['line']}"
              f"  ({note})", flush=True)
    return 1 if failed or not rows else 0


def check():
    gone = 0
    for row in load():
        path = os.path.join(ROOT, row["file"])
        number = locate(open(path).read().splitlines(), row) if os.path.exists(path) else None
        if number is None:
            gone += 1
            print(f"GONE     {row['id']} {row['file']}:{row['line']}")
        else:
            moved = f" (now {number + 1})" if number + 1 != int(row["line"]) else ""
            print(f"FOUND    {row['id']} {row['file']}:{row['line']}{moved}")
    print(f"mutants: {gone} of {len(load())} rows gone")
    return 1 if gone else 0


if __name__ == "__main__":
    if len(sys.argv) in (5, 6) and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4], *sys.argv[5:])
    elif len(sys.argv) == 3 and sys.argv[1] == "gain":
        gain(sys.argv[2])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    elif len(sys.argv) == 2 and sys.argv[1] == "check":
        sys.exit(check())
    elif len(sys.argv) >= 2 and sys.argv[1] == "prove":
        sys.exit(prove_only(sys.argv[2:]))
    else:
        sys.exit(__doc__)
