#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Deliberate test bugs. Each row of mutants.tsv is one fault, applied to a
copy of the repository and run against the test named in the row.

  mutants.py draw PREFIX=TEST ... [--count N] [--seed S]  add rows (never rewrites);
      PREFIX matches the file name after wtt_, the longest match wins
  mutants.py run [--only ID,...] [--jobs J]            apply and run each row
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.tsv"
MAX_WAIVERS = 2
NOTE = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of the\n"
        "# repository by mutants.py, never to the product. Rows are only added.\n")
HEADER = "id\tfile\tline\tkind\ttest\told\tnew\n"

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " > "),
    (" > ", " < "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|done|enable|_en|lock|up)\b|_state|_valid|_ready|_en\b")
# Declarations, comments and reset branches are not drawn
SKIP = re.compile(r"^\s*(//|localparam|parameter|input|output|logic|typedef|import|module|endmodule|`"
                  r"|if \(!\w*rst\w*\))")


def candidates():
    files = [f for f in (REPO / "rtl").rglob("*.sv")
             if "sva" not in f.parts and f.name not in ("wtt_pkg.sv", "wtt_core.sv")]
    pool = {"control": [], "data": []}
    for path in sorted(files):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or not any(old in text for old, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pool[kind].append(f"{path.relative_to(REPO)}:{number}")
    return pool


def shuf(items, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 100000"],
                            capture_output=True, check=True).stdout
    seedfile = REPO / "build" / "mutants" / "seed"
    seedfile.parent.mkdir(parents=True, exist_ok=True)
    seedfile.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seedfile}"],
                         input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.split()


def mutate(text):
    for old, new in OPERATORS:
        if old in text:
            return old, new
    return None


def load():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return [dict(zip(HEADER.strip().split("\t"), line.split("\t"))) for line in lines[1:]]


def draw(args):
    tests = dict(item.split("=", 1) for item in args.tests)
    rows = load()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = candidates()
    added = []
    for kind in ("control", "data"):
        items = [c for c in pool[kind] if tuple(c.split(":")) not in taken]
        for site in shuf(items, args.count // 2, f"{args.seed}-{kind}"):
            file, line = site.split(":")
            text = (REPO / file).read_text().splitlines()[int(line) - 1]
            stem = Path(file).stem[len("wtt_"):]
            keys = [key for key in tests if stem.startswith(key)]
            if not keys:
                sys.exit(f"no test named for {stem}")
            unit = max(keys, key=len)
            old, new = mutate(text)
            added.append([file, line, kind, tests[unit], text.strip(), text.replace(old, new, 1).strip()])
    start = len(rows) + 1
    with TABLE.open("a") as table:
        if not rows:
            table.write(NOTE + HEADER)
        for index, row in enumerate(added, start):
            table.write("\t".join([f"M{index:02d}"] + row) + "\n")
    print(f"added {len(added)} rows")


def apply(row, dest):
    """Replace the drawn line, found by its text nearest its recorded number."""
    path = dest / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    number = min(matches, key=lambda n: abs(n + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row):
    dest = REPO / "build" / "mutants" / row["id"]
    shutil.rmtree(dest, ignore_errors=True)
    files = subprocess.run(["git", "ls-files"], cwd=REPO, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(REPO / name, target)
    if not apply(row, dest):
        return "line gone"
    # Copies differ in one line, so a shared compiler cache keeps rebuilds short
    env = dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=str(REPO / "build" / "ccache"),
               CCACHE_BASEDIR=str(REPO / "build" / "mutants"), CCACHE_NOHASHDIR="1",
               DV_JOBS="2", UNIT_JOBS="2")
    if row["test"].startswith("unit-"):
        result = subprocess.run(["make", "-s", row["test"]], cwd=dest, capture_output=True,
                                text=True, env=env)
        built = re.search(r"^(PASS|FAIL)", result.stdout, re.M) is not None
        return "no build" if not built else "killed" if result.returncode else "SURVIVED"
    build = subprocess.run(["make", "-s", "dv-build"], cwd=dest, capture_output=True,
                           text=True, env=env)
    if build.returncode != 0:
        return "no build"
    result = subprocess.run(["make", "-s", "test", f"TEST={row['test']}", "SEED=1"],
                            cwd=dest, capture_output=True, text=True, env=env)
    return "killed" if result.returncode else "SURVIVED"


def run(args):
    rows = load()
    if args.only:
        rows = [r for r in rows if r["id"] in args.only.split(",")]
    if not rows:
        sys.exit("no mutant selected")
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in zip(rows, pool.map(run_one, rows)):
            results.append((row["id"], outcome))
            print(f"{row['id']} {row['file']} {row['test']} {outcome}", flush=True)
    waived = waivers()
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"more than {MAX_WAIVERS} waivers")
    survived = [r for r in results if r[1] == "SURVIVED" and r[0] not in waived]
    excused = [r for r in results if r[1] == "SURVIVED" and r[0] in waived]
    broken = [r for r in results if r[1] in ("no build", "line gone")]
    for name, _ in excused:
        print(f"{name} waived: {waived[name]}")
    print(f"mutants: {sum(r[1] == 'killed' for r in results)} killed, {len(survived)} survived, "
          f"{len(excused)} waived, {len(broken)} not run")
    return 1 if survived or broken else 0


def waivers():
    if not WAIVERS.exists():
        return {}
    rows = [line.split("\t", 1) for line in WAIVERS.read_text().splitlines()
            if line and not line.startswith("#")]
    return {name: reason for name, reason in rows}


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("tests", nargs="+")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="wasatch")
    r = sub.add_parser("run")
    r.add_argument("--only", default="")
    r.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
