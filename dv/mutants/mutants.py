#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Deliberate test bugs. Each row of mutants.tsv is one fault, applied to a
copy of the repository and run against the test named in the row.

  mutants.py draw PREFIX=TEST ... [--count N] [--seed S]  add rows (never rewrites);
      PREFIX matches the file name after wtt_, the longest match wins
  mutants.py run [--only ID,...] [--jobs J] [--limit S] [--copies] [--waived]  apply and run each row
  mutants.py schema  build the schema bench of the top-level rows alone

The test column names a top-level test of the suite, a unit bench target
(unit-...), or equiv:MODULE for a fault that is proved equivalent on that
module, or on a wrapper of that name in formal/ that models the module's
environment. Top-level rows share one schema bench (see below) unless
--copies is given. A run fails on a survivor and on a row that could not be
run (no build, time-out, crash or an undecided proof). A row whose drawn line
was rewritten leaves the table and is named in the summary. A waived row is
reported with its waiver and not run, unless --waived is given.
"""
import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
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


def draw_commit(row):
    """The commit that added the row to the table, or None without history."""
    out = subprocess.run(["git", "log", "--reverse", "--format=%H", "-S", f"{row['id']}\t", "--",
                          str(TABLE.relative_to(REPO))],
                         cwd=REPO, capture_output=True, text=True)
    commits = out.stdout.split()
    return commits[0] if out.returncode == 0 and commits else None


def locate(row):
    """Index of the drawn line in the current file, or None if it is gone.

    The recorded number refers to the file as it was when the row was drawn.
    It is carried through every later change of the file with git diff, so
    that a line with the same text elsewhere (a reset branch, say) is never
    taken instead. A line that was itself changed is gone. Without history
    only a unique match of the text is taken.
    """
    path = REPO / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    commit = draw_commit(row)
    if commit is None:
        matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        return matches[0] if len(matches) == 1 else None
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", row["file"]], cwd=REPO,
                          capture_output=True, text=True, check=True).stdout
    number = int(row["line"])
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff, re.M):
        start, removed = int(hunk.group(1)), int(hunk.group(2) or 1)
        added = int(hunk.group(3) or 1)
        if removed and start <= number < start + removed:
            return None
        # A pure insertion is placed after its start line
        if (start + removed <= number) if removed else (start < number):
            shift += added - removed
    index = number + shift - 1
    if not 0 <= index < len(lines) or lines[index].strip() != row["old"]:
        return None
    return index


def apply(row, dest):
    """Replace the drawn line in the copy with the row's new text."""
    index = locate(row)
    if index is None:
        return False
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


# -----------------------------------------------------------------------------
# Mutant schema of the top-level rows
# -----------------------------------------------------------------------------
#
# Every top-level row is built into one copy of the repository, so that the
# two-node bench is verilated and compiled once for all of them. On each
# drawn line the changed part is replaced by a choice between the new and
# the old text on a package variable, which the bench reads from +MUTANT=N
# (N is the row's number, and 0 or no plusarg keeps every line as drawn):
#
#   - The smallest parenthesized group of the old line that holds every
#     changed character (and is not the argument list of a call) becomes
#     ((wtt_mutant_pkg::mutant_sel == N) ? (new group) : (old group)). An if
#     condition is such a group, as are the operands in M04, M06, M07, M17
#     and M21.
#   - A line without such a group that is an assignment (x <= e; x = e;
#     assign x = e;) keeps its left side, and its right side becomes
#     (mutant_sel == N) ? (new) : (old). This covers M03, M10, M11, M16, M18,
#     M22, M25 and M26.
#   - Any other line is not put in the schema, and its row is run on a copy
#     of its own as the unit rows are.
#
# The product files are never changed. The schema exists only under build/.

SCHEMA_PKG = """\
package wtt_mutant_pkg;
  int unsigned mutant_sel = 0;
endpackage
"""

SCHEMA_READ = """\

  initial begin
    if (!$value$plusargs("MUTANT=%d", wtt_mutant_pkg::mutant_sel)) begin
      wtt_mutant_pkg::mutant_sel = 0;
    end
    $display("MUTANT %0d", wtt_mutant_pkg::mutant_sel);
  end
"""

SELECT = "wtt_mutant_pkg::mutant_sel"


def groups(text):
    """Spans (open, close) of the balanced parentheses of a line."""
    stack, spans = [], []
    for index, char in enumerate(text):
        if char == "(":
            stack.append(index)
        elif char == ")" and stack:
            spans.append((stack.pop(), index))
    return spans


def top_level_comma(text):
    depth = 0
    for char in text:
        depth += (char in "([{") - (char in ")]}")
        if char == "," and depth == 0:
            return True
    return False


def schema_line(old, new, number):
    """The old line with its change selected by mutant number, or None."""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    end_old = len(old) - suffix
    growth = len(new) - len(old)
    test = f"({SELECT} == {number})"

    spans = sorted((close - open_, open_, close) for open_, close in groups(old)
                   if open_ < prefix and close >= end_old)
    for _, open_, close in spans:
        caller = old[:open_].rstrip()
        if open_ > 0 and old[open_ - 1] not in " (!~&|^" and not caller.endswith(("if", "'")):
            continue
        old_group = old[open_:close + 1]
        new_group = new[open_:close + 1 + growth]
        if top_level_comma(old_group[1:-1]) or (0, len(new_group) - 1) not in groups(new_group):
            continue
        return f"{old[:open_]}({test} ? {new_group} : {old_group}){old[close + 1:]}"

    assignment = re.compile(r"^((?:assign\s+)?[\w.\[\]:]+\s*(?:<=|=)\s*)(.*);$")
    old_match, new_match = assignment.match(old), assignment.match(new)
    if old_match and new_match and old_match.group(1) == new_match.group(1):
        return f"{old_match.group(1)}{test} ? ({new_match.group(2)}) : ({old_match.group(2)});"
    return None


def number_of(row):
    return int(row["id"].lstrip("M"))


def build_schema(rows, dest):
    """Copy the repository and select every row's change on its number.

    Returns the rows placed in the schema and, for the others, the reason.
    """
    copy_tree(dest)
    placed, left = [], {}
    for row in rows:
        index = locate(row)
        if index is None:
            left[row["id"]] = "line gone"
            continue
        path = dest / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        if lines[index].strip() != row["old"]:
            left[row["id"]] = "line shared with another row"
            continue
        text = schema_line(row["old"], row["new"], number_of(row))
        if text is None:
            left[row["id"]] = "no schema"
            continue
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + text + "\n"
        path.write_text("".join(lines))
        placed.append(row)

    (dest / "rtl" / "wtt_mutant_pkg.sv").write_text(SCHEMA_PKG)
    file_list = dest / "rtl" / "wtt.f"
    file_list.write_text("rtl/wtt_mutant_pkg.sv\n" + file_list.read_text())
    bench = dest / "dv" / "tb" / "wtt_tb_top.sv"
    text = bench.read_text()
    header_end = text.index("\n);\n", text.index("module wtt_tb_top")) + len("\n);\n")
    bench.write_text(text[:header_end] + SCHEMA_READ + text[header_end:])
    return placed, left


def suite_entry(name):
    """Seed of the test's first line in the suite, and whether it is a known issue."""
    known = (REPO / "dv" / "known_issues.list").read_text().split("\n")
    if any(line.split()[:1] == [name] for line in known):
        return None, "known issue"
    for line in (REPO / "dv" / "tests.list").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == name:
            if len(fields) > 2:
                return None, "plusargs"
            return (fields[1] if len(fields) > 1 else "1"), None
    return None, "not in the suite"


def call(command, cwd, env, limit):
    """Run a command in its own process group, so that a time-out ends the simulator too."""
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, output


def verdict(log, name, seed):
    """Killed only by a failing check, the cycle watchdog or an assertion."""
    if not log.exists():
        return "no log"
    text = log.read_text(errors="replace")
    exit_code = re.search(r"^EXIT (\d+)$", text, re.M)
    if exit_code is None:
        return "no exit"
    if re.search(rf"^TEST {name} SEED {seed} PASS$", text, re.M):
        return "SURVIVED" if exit_code.group(1) == "0" else "crash"
    if int(exit_code.group(1)) >= 128:
        return "crash"

    # A failing test still ends with $finish and exit 0; an assertion stops the run
    if re.search(rf"^TEST {name} SEED {seed} FAIL", text, re.M):
        return "killed"
    if re.search(r"^(\[\d+\] )?%Error: .*Assertion failed", text, re.M) and exit_code.group(1) != "0":
        return "killed"
    return "crash"


# Miter of the unit as in the repository (gold) and as mutated in the copy
# (gate). Every flop starts free in both, and the wrapper holds all resets
# low in the first cycle, so the proof covers every run that begins with a
# reset. Undefined constants become zero alike in both designs.
MITER_SCRIPT = """\
read_slang {gold} --top {top}
hierarchy -top {top}
proc
flatten
rename {top} gold
design -stash gold
read_slang {gate} --top {top}
hierarchy -top {top}
proc
flatten
rename {top} gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter
hierarchy -top miter
write_json miter.json
write_rtlil miter.il
"""

AIGER_SCRIPT = """\
read_rtlil miter.il
read_verilog wrapper.v
hierarchy -top equiv_top
flatten
proc
memory
{clocking}
setundef -zero
opt_clean
aigmap
write_aiger -zinit miter.aig
"""


def wrapper(ports):
    inputs = [(name, len(port["bits"])) for name, port in ports.items()
              if port["direction"] == "input"]
    clocks = [name for name, _ in inputs if name.endswith("clk")]
    connections = [f".{name}({name} & started)" if name.endswith("rst_n") else f".{name}({name})"
                   for name, _ in inputs]
    lines = [f"module equiv_top ({', '.join([name for name, _ in inputs] + ['trigger'])});"]
    lines += [f"  input [{width - 1}:0] {name};" for name, width in inputs]
    lines += ["  output trigger;",
              "  reg started = 1'b0;",
              f"  always @(posedge {clocks[0]}) started <= 1'b1;",
              f"  miter u_miter ({', '.join(connections + ['.trigger(trigger)'])});",
              "endmodule"]
    return "\n".join(lines) + "\n", len(clocks)


def prove(top, dest, limit):
    work = dest / "build" / "equiv"
    work.mkdir(parents=True, exist_ok=True)
    sources = (REPO / "rtl" / "wtt.f").read_text().split()
    # A proof top that is not a unit of the RTL is a wrapper in formal/ that
    # models the unit's environment. It is read unchanged into both sides.
    harness = REPO / "formal" / f"{top}.sv"
    extra = f" {harness}" if harness.exists() else ""
    gold = " ".join(str(REPO / name) for name in sources) + extra
    gate = " ".join(str(dest / name) for name in sources) + extra
    env = dict(os.environ, TMPDIR="/tmp")
    (work / "miter.ys").write_text(MITER_SCRIPT.format(gold=gold, gate=gate, top=top))
    code, _ = call(["yosys", "-q", "-l", "miter.log", "miter.ys"], work, env, limit)
    if code != 0:
        return "tool error" if code is not None else "timeout"
    ports = json.loads((work / "miter.json").read_text())["modules"]["miter"]["ports"]
    text, clocks = wrapper(ports)
    (work / "wrapper.v").write_text(text)
    # One clock ticks every step; several clocks become free inputs
    clocking = "async2sync\ndffunmap\ntechmap" if clocks == 1 else "clk2fflogic\ntechmap"
    (work / "aiger.ys").write_text(AIGER_SCRIPT.format(clocking=clocking))
    code, _ = call(["yosys", "-q", "-l", "aiger.log", "aiger.ys"], work, env, limit)
    if code != 0:
        return "tool error" if code is not None else "timeout"
    code, output = call(["yosys-abc", "-c", "read_aiger miter.aig; print_stats; dprove"], work, env,
                        limit)
    (work / "dprove.log").write_text(output)
    if code is None:
        return "timeout"
    if re.search(r"^Networks are equivalent", output, re.M):
        return "equivalent"
    if re.search(r"^Networks are not equivalent", output, re.M):
        return "SURVIVED"
    return "undecided"


def copy_tree(dest):
    shutil.rmtree(dest, ignore_errors=True)
    files = subprocess.run(["git", "ls-files"], cwd=REPO, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(REPO / name, target)


def sync_tree(source, dest):
    """Copy only the files whose text differs, so that make keeps a current bench."""
    for path in source.rglob("*"):
        if path.is_dir():
            continue
        target = dest / path.relative_to(source)
        if target.exists() and target.read_bytes() == path.read_bytes():
            continue
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(path, target)


def job_env():
    # Copies differ in a few lines, so a shared compiler cache keeps rebuilds short
    env = dict(os.environ, DV_JOBS=os.environ.get("DV_JOBS", "2"),
               UNIT_JOBS=os.environ.get("UNIT_JOBS", "2"))
    env.setdefault("OBJCACHE", "ccache")
    env.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    env.setdefault("CCACHE_BASEDIR", str(REPO / "build" / "mutants"))
    env.setdefault("CCACHE_NOHASHDIR", "1")
    return env


def run_one(row, limit):
    dest = REPO / "build" / "mutants" / row["id"]
    copy_tree(dest)
    if not apply(row, dest):
        return "line gone"
    env = job_env()

    if row["test"].startswith("equiv:"):
        return prove(row["test"].split(":", 1)[1], dest, limit)

    if row["test"].startswith("unit-"):
        code, output = call(["make", "-s", row["test"]], dest, env, limit)
        if code is None:
            return "timeout"
        built = re.search(r"^(PASS|FAIL)", output, re.M) is not None
        return "no build" if not built else "killed" if code else "SURVIVED"

    seed, problem = suite_entry(row["test"])
    if problem:
        return problem
    code, _ = call(["make", "-s", "dv-build"], dest, env, limit)
    if code is None:
        return "timeout"
    if code != 0:
        return "no build"
    code, _ = call(["make", "-s", "test", f"TEST={row['test']}", f"SEED={seed}"], dest, env, limit)
    if code is None:
        return "timeout"
    logs = sorted(dest.glob(f"build/dv_logs_n*/{row['test']}_{seed}.log"))
    return verdict(logs[-1], row["test"], seed) if logs else "no log"


SCHEMA_DIR = REPO / "build" / "mutants" / "schema"


def top_level(row):
    return not row["test"].startswith(("unit-", "equiv:"))


def schema_build(rows, limit):
    """Generate the schema copy and build its bench once. Returns the placed
    rows, the rows left out with their reasons, and the build outcome."""
    staging = REPO / "build" / "mutants" / "schema.new"
    placed, left = build_schema(rows, staging)
    sync_tree(staging, SCHEMA_DIR)
    shutil.rmtree(staging, ignore_errors=True)
    code, output = call(["make", "-s", "dv-build"], SCHEMA_DIR, job_env(), limit)
    (SCHEMA_DIR / "build").mkdir(exist_ok=True)
    (SCHEMA_DIR / "build" / "schema_build.out").write_text(output)
    outcome = "timeout" if code is None else "built" if code == 0 else "no build"
    return placed, left, outcome


def schema_test(name, number, limit):
    """Run a suite test on the schema bench with one mutant selected."""
    seed, problem = suite_entry(name)
    if problem:
        return problem
    # Each run has a folder of its own, and the runs with no mutant one per test
    folder = f"M{number:02d}" if number else f"M00_{name}"
    logs = SCHEMA_DIR / "build" / "mutant_logs" / folder
    shutil.rmtree(logs, ignore_errors=True)
    code, _ = call(["make", "-s", "test", f"TEST={name}", f"SEED={seed}",
                    f"TEST_ARGS=+MUTANT={number}", f"DV_LOG_DIR=build/mutant_logs/{folder}"],
                   SCHEMA_DIR, job_env(), limit)
    if code is None:
        return "timeout"
    log = logs / f"{name}_{seed}.log"
    if not log.exists():
        return "no log"
    # The bench prints the number it read, so a lost plusarg never counts
    if not re.search(rf"^MUTANT {number}$", log.read_text(errors="replace"), re.M):
        return "no selection"
    return verdict(log, name, seed)


def run(args):
    rows = load()
    if args.only:
        by_id = {r["id"]: r for r in rows}
        rows = [by_id[name] for name in args.only.split(",") if name in by_id]
    if not rows:
        sys.exit("no mutant selected")
    waived = waivers()
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"more than {MAX_WAIVERS} waivers")

    # A waived row is reported from its waiver and not run again, unless
    # --waived asks for it. Its line must still exist.
    outcomes = {}
    held = [] if args.waived else [row for row in rows if row["id"] in waived]
    for row in held:
        outcomes[row["id"]] = "line gone" if locate(row) is None else "waived, not run"
        print(f"{row['id']} {row['file']} {row['test']} {outcomes[row['id']]}", flush=True)
    listed = rows
    rows = [row for row in rows if row not in held]

    jobs = args.jobs or max(1, (os.cpu_count() or 2) // 2)
    print(f"{len(rows)} mutants, {jobs} at a time, {args.limit} s limit each", flush=True)
    start = time.monotonic()

    def report(row, outcome, seconds):
        outcomes[row["id"]] = outcome
        print(f"{row['id']} {row['file']} {row['test']} {outcome} ({seconds:.0f} s)", flush=True)

    def task(row):
        begin = time.monotonic()
        return row, run_one(row, args.limit), time.monotonic() - begin

    # The schema bench builds beside the rows that run on copies of their own.
    # It always holds every top-level row of the table, so that a run of a
    # few rows finds the same bench current.
    top = [row for row in rows if top_level(row)] if not args.copies else []
    every = [row for row in load() if top_level(row)]
    with ThreadPoolExecutor(max_workers=1) as builder:
        build = builder.submit(schema_build, every, args.limit) if top else None
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            own = [row for row in rows if row not in top]
            pending = [pool.submit(task, row) for row in own]
            for future in pending:
                report(*future.result())

            if build is not None:
                begin = time.monotonic()
                placed, left, outcome = build.result()
                print(f"schema: {len(placed)} rows, bench {outcome} in "
                      f"{time.monotonic() - begin:.0f} s after the rows above", flush=True)
                placed = [row for row in placed if row in top]
                for row in top:
                    if row["id"] in left:
                        pending.append(pool.submit(task, row))
                if outcome != "built":
                    for row in placed:
                        report(row, f"schema {outcome}", 0)
                    placed = []

                # Every test also runs with no mutant selected, and a row
                # counts only where that run passes
                def schema_task(name, number):
                    begin = time.monotonic()
                    return schema_test(name, number, args.limit), time.monotonic() - begin

                baseline = {name: pool.submit(schema_task, name, 0)
                            for name in dict.fromkeys(row["test"] for row in placed)}
                selected = [(row, pool.submit(schema_task, row["test"], number_of(row)))
                            for row in placed]
                clean = {}
                for name, future in baseline.items():
                    outcome, seconds = future.result()
                    clean[name] = outcome == "SURVIVED"
                    print(f"M00 {name} with no mutant: "
                          f"{'passes' if clean[name] else outcome} ({seconds:.0f} s)", flush=True)
                for row, future in selected:
                    outcome, seconds = future.result()
                    report(row, outcome if clean[row["test"]] else "test fails with no mutant",
                           seconds)
                for future in pending[len(own):]:
                    report(*future.result())

    results = [(row["id"], outcomes[row["id"]]) for row in listed]
    killed = [r for r in results if r[1] in ("killed", "equivalent")]
    # A waiver covers a survivor, an undecided proof or a waived row held back,
    # never a row that failed to run
    open_ended = ("SURVIVED", "undecided", "waived, not run")
    survived = [r for r in results if r[1] in open_ended and r[0] not in waived]
    excused = [r for r in results if r[1] in open_ended and r[0] in waived]
    # A row whose drawn line has been rewritten leaves the table's count, as
    # its mutant no longer exists; it is named, not counted as run
    gone = [r for r in results if r[1] == "line gone"]
    broken = [r for r in results
              if r[1] not in ("killed", "equivalent", "line gone") + open_ended]
    for name, _ in excused:
        print(f"{name} waived: {waived[name]}")
    for name, _ in gone:
        print(f"{name} left the table: its line is gone")
    equivalent = sum(r[1] == "equivalent" for r in results)
    print(f"mutants: {len(killed) - equivalent} killed, {equivalent} proved equivalent, "
          f"{len(survived)} survived, {len(excused)} waived, {len(gone)} gone, "
          f"{len(broken)} not run in {time.monotonic() - start:.0f} s")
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
    r.add_argument("--jobs", type=int, default=int(os.environ.get("MUTANT_JOBS", "0")),
                   help="default: MUTANT_JOBS, else half the cores")
    r.add_argument("--limit", type=int, default=3600, help="wall-clock seconds per mutant")
    r.add_argument("--copies", action="store_true",
                   help="run the top-level rows on copies of their own, not on the schema")
    r.add_argument("--waived", action="store_true",
                   help="run the waived rows too, instead of reporting them from their waivers")
    b = sub.add_parser("schema", help="build the schema bench of the top-level rows only")
    b.add_argument("--limit", type=int, default=3600)
    args = parser.parse_args()
    if args.command == "schema":
        begin = time.monotonic()
        placed, left, outcome = schema_build([row for row in load() if top_level(row)], args.limit)
        print(f"schema: {' '.join(row['id'] for row in placed)}; bench {outcome} in "
              f"{time.monotonic() - begin:.0f} s")
        for name, reason in left.items():
            print(f"{name} left out: {reason}")
        return 0 if outcome == "built" else 1
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
