#!/usr/bin/env python3
"""Mutation testing: deliberate one-line RTL faults, each run against its test
on a copy of the repository. Each block (BLOCKS) has its own table, seed,
RTL folders and unit-to-test map: uart (odeon_trig: rtl/common and rtl/uart,
mutants.md) and spi (odeon_spi: rtl/spi, mutants_spi.md).

draw BLOCK: lists the candidate lines of the block's folders (synthesizable
code: always blocks and assign statements, outside the assertion sections),
splits them into control lines (a boolean or compare operator to flip) and
data lines (an arithmetic operator or constant to change), shuffles each
list with shuf --random-source on the fixed byte file made from the block's
seed, takes 15 of each and rewrites the block's table.

run: for every row of every block's table, copies rtl/ and tests/ to a folder
of its own, checks the old text is on the line, applies the fault, runs
tests/run.py FILTER there (FILTER is the row's test: test:variant, or
test:variant::case[,case]) and records killed (a failing check, assertion or
cycle watchdog) or survived. Each test of the tables must also pass without
the fault: on an unchanged copy, unless the last tests/run.py (make test)
ran all its cases on this very tree and they passed. The copies compile
through the compiler cache of this build folder. A missing table, a build
error, a wall-clock time-out or a table row that no longer matches the RTL
fails the run, and so does a survivor that is neither waived (at most two
per table) nor proved equivalent by eqy.
"""
import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "tests"))
import run as runner  # noqa: E402  (the test runner: its manifest and compiler cache)

BUILD = pathlib.Path(os.environ.get("OT_BUILD_DIR", ROOT / "build")) / "mutants"
PER_KIND = 15
JOBS_CAP = 6
MAX_WAIVERS = 2
# The random source: SHA-256 of "SEED i" for i = 0..2047, concatenated
# (64 KiB). The same bytes come from
#   for i in $(seq 0 2047); do printf '%s %d' SEED $i | sha256sum | cut -c1-64; done | xxd -r -p
SOURCE_BLOCKS = 2048

# The test run against a fault in each unit: the unit's own test, one variant.
UART_TESTS = {
    "ot_sync_2ff": "test_sync_2ff:w1_default",
    "ot_ram_1r1w": "test_ram_1r1w:default",
    "ot_tick_gen": "test_tick_gen:default",
    "ot_low_run": "test_low_run:acc_w24",
    "ot_glitch_filter": "test_glitch_filter:default",
    "ot_uart_rx": "test_uart_rx:os16",
    "ot_trig_match": "test_trig_match:default",
    "ot_cfg_shadow": "test_cfg_shadow:default",
    "ot_channel": "test_channel_cfg:os16",
    "ot_rec_pack": "test_rec_pack:default",
    "ot_rec_ring": "test_rec_ring:default",
    "ot_capture_ctrl": "test_capture_ctrl:default",
    "ot_axi_writer": "test_axi_writer:default",
    "odeon_trig": "test_top_smoke:default",
}
SPI_TESTS = {
    "os_line_filter": "test_spi_line_filter:default",
    "os_decoder": "test_spi_decoder:default",
    "os_lane": "test_spi_lane:default",
    "os_trig_match": "test_spi_trig_match:default",
    "os_rec_pack": "test_spi_rec_pack:default",
    "os_cfg_shadow": "test_spi_cfg_shadow:default",
    "odeon_spi": "test_spi_capture:default",
}
# Each block: its table, seed, RTL folders, file list (for eqy) and unit tests.
BLOCKS = {
    "uart": {"table": "mutants.md", "seed": "odeon-trig-mutants-1", "title": "Mutants",
             "folders": ("common", "uart"), "flist": "rtl/uart/odeon_trig.f",
             "tests": UART_TESTS},
    "spi": {"table": "mutants_spi.md", "seed": "odeon-spi-mutants-1",
            "title": "Mutants of odeon-spi", "folders": ("spi",), "flist": "rtl/spi/odeon_spi.f",
            "tests": SPI_TESTS},
}


def table_of(block):
    return ROOT / "tests" / "mutants" / BLOCKS[block]["table"]

# (old, new) in order of preference; the first that occurs on a line is its
# fault, applied to its first occurrence. Control: the decision terms.
CONTROL_OPS = [("&&", "||"), (r"\|\|", "&&"), ("==", "!="), ("!=", "=="), (">=", ">"),
               (r"(?<![<=])<(?![<=])", "<="), (r"(?<![->=])>(?![>=])", ">="),
               (r"!(?=[\w(])", "")]
# Data: values and arithmetic.
DATA_OPS = [(r"\+ 1'b1", "- 1'b1"), (r" \+ ", " - "), (r" - ", " + "), (r" \^ ", " | "),
            ("1'b0", "1'b1"), ("1'b1", "1'b0"), (r"'0\b", "'1"), (r"'1\b", "'0")]


def rtl_files(block):
    return sorted(p for folder in BLOCKS[block]["folders"]
                  for p in (ROOT / "rtl" / folder).glob("*.sv") if not p.name.endswith("_pkg.sv"))


def code_lines(path):
    """(line number, text) of the lines inside always blocks and assign
    statements, outside the assertion section and the reset branches."""
    out = []
    depth = 0
    reset_depth = None  # depth of the open reset branch
    in_assign = False
    in_checks = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.split("//")[0].rstrip()
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        step = len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        if depth == 0 and stripped.startswith("always"):
            depth = step
            continue
        if depth > 0:
            if "rst_ni" in stripped:
                reset_depth = depth + 1
            elif reset_depth is not None and stripped.startswith("end") and depth == reset_depth:
                reset_depth = None
            elif reset_depth is None and stripped and not re.match(
                    r"(for|end|begin|case|endcase|default)\b", stripped):
                out.append((number, text))
            depth += step
            continue
        if stripped.startswith("assign"):
            in_assign = True
        if in_assign:
            out.append((number, text))
            in_assign = not stripped.endswith(";")
    return out


def first_fault(text, ops):
    """(old, new) code of the line: its first matching operator changed."""
    code = text.split("//")[0].strip()
    for pattern, token in ops:
        match = re.search(pattern, code)
        if match:
            return code, code[:match.start()] + token + code[match.end():]
    return None


def candidates(block):
    control, data = [], []
    for path in rtl_files(block):
        rel = str(path.relative_to(ROOT))
        for number, text in code_lines(path):
            if first_fault(text, CONTROL_OPS):
                control.append(f"{rel}:{number}")
            elif first_fault(text, DATA_OPS):
                data.append(f"{rel}:{number}")
    return control, data


def random_source(seed):
    BUILD.mkdir(parents=True, exist_ok=True)
    path = BUILD / f"random_source.{seed}.bin"
    path.write_bytes(b"".join(hashlib.sha256(f"{seed} {i}".encode()).digest()
                              for i in range(SOURCE_BLOCKS)))
    return path


def shuffled(items, source):
    proc = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                          capture_output=True, text=True, check=True)
    return proc.stdout.split()


def esc(text):
    return "`" + text.replace("|", "\\|") + "`"


def unesc(cell, table):
    cell = cell.strip()
    if not (cell.startswith("`") and cell.endswith("`")):
        raise SystemExit(f"{table.name}: not a code cell: {cell}")
    return cell[1:-1].replace("\\|", "|")


HEADER = """# {title}: deliberate test bugs

These are deliberate test bugs: one-line faults planted in a copy of the RTL
to check that the tests notice them. None of them is ever applied to the
work tree or the product. `make mutants` applies each row to its own copy of
the repository and runs the named test there; `make mutants-draw
BLOCK={block}` draws the lines again from the seed below on the RTL as it
stands and rewrites this table (results are cleared; run `make mutants`
again).

Draw: candidate lines are the synthesizable lines of {files}
except the packages (inside `always` blocks and `assign` statements, outside the
assertion sections and the reset branches, no loop headers: reset values are
the reset tests' and the netlist X check's). A line with a boolean or
compare operator is a *control* line (its first such operator is flipped);
any other line with an arithmetic operator or constant is a *data* line (the
first is changed). Each list is shuffled once with
`shuf --random-source=FILE` and the first {per_kind} of each are taken. FILE
is 64 KiB: the SHA-256 digests of `"{seed} i"` for i = 0..{last},
concatenated (seed `{seed}`); the same bytes come from

    for i in $(seq 0 {last}); do printf '%s %d' {seed} $i | sha256sum | cut -c1-64; done | xxd -r -p > FILE

Test: the unit's own test, narrowed after the draw to the case or cases that
catch the fault (`test:variant::case`), so that the run stays short; a fault
drawn again keeps its test. Every test of the column must also pass
without the fault: in the last `make test` if it ran on this very tree,
else on an unchanged copy.

Killed: the test fails by a check, an SV assertion or its cycle watchdog. A
build error or a wall-clock time-out is not a kill and fails the target.

| id | file | line | old | new | kind | test | result |
|---|---|---|---|---|---|---|---|
"""

FOOTER = """
## Waivers

At most two survivors may be waived, each with its reason, as `- mNN: reason`.

## Equivalent

Survivors proved equivalent to the original unit by eqy (run by `make
mutants`), as `- mNN: reason`.
"""


def draw(args):
    block = args.block
    table, seed = table_of(block), BLOCKS[block]["seed"]
    control, data = candidates(block)
    source = random_source(seed)
    picked = []
    for kind, items in (("control", control), ("data", data)):
        taken = [line for line in shuffled(items, source)
                 if line not in {where for _, where in picked}][:PER_KIND]
        if len(taken) < PER_KIND:
            raise SystemExit(f"only {len(taken)} {kind} lines")
        picked += [(kind, line) for line in taken]
    # A fault drawn again keeps the catching test chosen for it before.
    chosen = {}
    if table.exists():
        chosen = {(row["file"], row["old"]): row["test"] for row in read_table(table)[0]}
    rows = []
    for index, (kind, where) in enumerate(picked, 1):
        rel, number = where.rsplit(":", 1)
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1].split("//")[0]
        old, new = first_fault(text, CONTROL_OPS if kind == "control" else DATA_OPS)
        test = chosen.get((rel, old), BLOCKS[block]["tests"][pathlib.Path(rel).stem])
        rows.append(f"| m{index:02d} | {rel} | {number} | {esc(old)} | {esc(new)} | {kind} "
                    f"| {test} | not run |")
    files = " and ".join(f"`rtl/{folder}/*.sv`" for folder in BLOCKS[block]["folders"])
    table.write_text(HEADER.format(title=BLOCKS[block]["title"], block=block, files=files,
                                   per_kind=PER_KIND, seed=seed, last=SOURCE_BLOCKS - 1)
                     + "\n".join(rows) + "\n" + FOOTER)
    print(f"{len(control)} control and {len(data)} data candidate lines; "
          f"{len(rows)} drawn into {table.relative_to(ROOT)}")
    return 0


def read_table(table):
    rows, waivers, equivalent = [], {}, {}
    section = None
    for line in table.read_text().splitlines():
        if line.startswith("## "):
            section = line[3:].strip().lower()
        elif line.startswith("| m") and section is None:
            cells = [c.strip() for c in re.split(r"(?<!\\)\|", line)[1:-1]]
            if len(cells) != 8:
                raise SystemExit(f"{table.name}: bad row: {line}")
            rows.append({"id": cells[0], "file": cells[1], "line": int(cells[2]),
                         "old": unesc(cells[3], table), "new": unesc(cells[4], table),
                         "kind": cells[5], "test": cells[6]})
        elif line.startswith("- m") and section in ("waivers", "equivalent"):
            ident, _, reason = line[2:].partition(":")
            if not reason.strip():
                raise SystemExit(f"{table.name}: {ident} needs a reason")
            (waivers if section == "waivers" else equivalent)[ident.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        raise SystemExit(f"{table.name}: {len(waivers)} waivers, at most {MAX_WAIVERS}")
    return rows, waivers, equivalent


def make_copy(row):
    work = BUILD / row["block"] / row["id"]
    if work.exists():
        shutil.rmtree(work)
    repo = work / "repo"
    for part in ("rtl", "tests"):
        shutil.copytree(ROOT / part, repo / part,
                        ignore=shutil.ignore_patterns("__pycache__", "sim_build"))
    if row.get("baseline"):
        return work, None
    path = repo / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    line = lines[row["line"] - 1]
    code = line.split("//")[0]
    if code.strip() != row["old"]:
        return work, f"table out of date: `{row['old']}` not on {row['file']}:{row['line']}"
    lines[row["line"] - 1] = line.replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return work, None


def run_one(row):
    work, problem = make_copy(row)
    if problem:
        return row, "error", problem
    repo = work / "repo"
    env = dict(os.environ, OT_BUILD_DIR=str(work / "build"), OT_COVERAGE="0",
               OT_CCACHE_DIR=str(runner.CCACHE_DIR),
               OT_TIMEOUT_FACTOR=os.environ.get("OT_TIMEOUT_FACTOR", "1"))
    proc = subprocess.run([sys.executable, str(repo / "tests" / "run.py"), "-j", "1",
                           row["test"]], cwd=repo, env=env, capture_output=True, text=True)
    (work / "run.txt").write_text(proc.stdout + proc.stderr)
    if "wall-clock time-out" in proc.stdout:
        return row, "error", "wall-clock time-out"
    failed, errors = [], []
    for results in (work / "build" / "test").glob("*/results.xml"):
        for case in ET.parse(results).getroot().iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed.append(case.get("name"))
    for log in (work / "build" / "test").glob("*/build.log"):
        if re.search(r"^%Error", log.read_text(errors="replace"), re.M):
            errors.append(log.parent.name)
    if errors or "(build or run)" in proc.stdout:
        return row, "error", "build error or no test result"
    if row.get("baseline"):
        if failed or proc.returncode:
            return row, "error", f"fails without any fault: {', '.join(sorted(failed))}"
        return row, "passed", ""
    if failed:
        return row, "killed", ", ".join(sorted(failed))
    if proc.returncode:
        return row, "error", f"run.py exit {proc.returncode} with every case passing"
    return row, "survived", ""


def prove_equivalent(row, jobs):
    """eqy on the unit alone: the original against the faulty copy, its
    partitions proved in parallel."""
    work = BUILD / row["block"] / row["id"]
    unit = pathlib.Path(row["file"]).stem
    flist = BLOCKS[row["block"]]["flist"]
    conf = work / "eqy.eqy"
    conf.write_text(f"""[gold]
read_slang -DSYNTHESIS -F {ROOT / flist} --top {unit}
prep -flatten -top {unit}
memory_map

[gate]
read_slang -DSYNTHESIS -F {work / 'repo' / flist} --top {unit}
prep -flatten -top {unit}
memory_map

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
""")
    proc = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(conf)],
                          capture_output=True, text=True, env=dict(os.environ, TMPDIR="/tmp"))
    (work / "eqy.txt").write_text(proc.stdout + proc.stderr)
    return proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout


def record(block, results):
    table = table_of(block)
    text = table.read_text().splitlines()
    by_id = {row["id"]: (state, detail) for row, state, detail in results
             if row["block"] == block}
    out = []
    for line in text:
        match = re.match(r"\| (m\d+) \|", line)
        if match and match.group(1) in by_id:
            state, _ = by_id[match.group(1)]
            cells = re.split(r"(?<!\\)\|", line)
            cells[-2] = f" {state} "
            line = "|".join(cells)
        out.append(line)
    table.write_text("\n".join(out) + "\n")


def passed_in_make_test(job):
    """True if the last tests/run.py ran every case of the job on the tree as
    it is now, nothing changed during that run, and the job passed."""
    try:
        manifest = json.loads(runner.MANIFEST.read_text())
        entry = manifest["jobs"].get(job)
        return bool(entry and entry["all_cases"] and entry["result"] == "passed"
                    and not manifest["changed_during_run"]
                    and manifest["files"] == runner.tree_digests())
    except (OSError, ValueError, KeyError, TypeError, AttributeError):
        return False


def run(args):
    rows, waivers, equivalent, bad = [], {}, {}, []
    if set(args.blocks) - set(BLOCKS):
        raise SystemExit(f"no such block: {', '.join(sorted(set(args.blocks) - set(BLOCKS)))}")
    for block in args.blocks or list(BLOCKS):
        table = table_of(block)
        if not table.exists():
            bad.append(f"{table.relative_to(ROOT)} is missing: run make mutants-draw BLOCK={block}")
            continue
        block_rows, block_waivers, block_equivalent = read_table(table)
        if len(block_rows) != 2 * PER_KIND:
            bad.append(f"{table.name} holds {len(block_rows)} rows, not {2 * PER_KIND}: "
                       f"run make mutants-draw BLOCK={block}")
            continue
        rows += [dict(row, block=block) for row in block_rows]
        waivers.update({(block, ident): why for ident, why in block_waivers.items()})
        equivalent.update({(block, ident): why for ident, why in block_equivalent.items()})
    if bad:
        print("mutants FAILED:\n  " + "\n  ".join(bad))
        return 1
    jobs = max(1, min(args.j, JOBS_CAP))
    # Each test named in the tables must pass without the fault: a kill
    # counts only against a test that passes. One unchanged copy per test job,
    # with every case the tables name in it, unless make test ran it on this
    # tree and it passed.
    by_job = {}
    for row in rows:
        job, _, cases = row["test"].partition("::")
        by_job.setdefault(job, set()).update(cases.split(",") if cases else [""])
    baselines = []
    for index, (job, cases) in enumerate(sorted(by_job.items()), 1):
        if passed_in_make_test(job):
            print(f"base{index:02d} unchanged RTL ({job}): passed in the last make test "
                  "of this tree", flush=True)
            continue
        baselines.append({"id": f"base{index:02d}", "block": "base", "baseline": True,
                          "test": job if "" in cases else f"{job}::{','.join(sorted(cases))}"})
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, row) for row in baselines + rows]
        for row, state, detail in (f.result() for f in concurrent.futures.as_completed(futures)):
            if row.get("baseline"):
                print(f"{row['id']} unchanged RTL ({row['test']}): {state} {detail}", flush=True)
                if state != "passed":
                    bad.append(f"{row['test']}: {detail}")
                continue
            results.append((row, state, detail))
            if args.record:
                record(row["block"], results)
            print(f"{row['block']} {row['id']} {row['file']}:{row['line']} `{row['old']}` -> "
                  f"`{row['new']}` ({row['kind']}, {row['test']}): {state} {detail}", flush=True)
    for row, state, detail in results:
        key = (row["block"], row["id"])
        if state == "error":
            bad.append(f"{row['block']} {row['id']}: {detail}")
        elif state == "survived":
            if key in equivalent:
                if prove_equivalent(row, jobs):
                    print(f"{row['block']} {row['id']}: proved equivalent by eqy")
                else:
                    bad.append(f"{row['block']} {row['id']}: survived; "
                               "eqy did not prove it equivalent")
            elif key not in waivers:
                bad.append(f"{row['block']} {row['id']}: survived")
    killed = sum(1 for _, state, _ in results if state == "killed")
    print(f"{killed} of {len(results)} killed")
    if bad:
        print("mutants FAILED:\n  " + "\n  ".join(bad))
        return 1
    print("mutants passed")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="cmd", required=True)
    drawer = sub.add_parser("draw")
    drawer.add_argument("block", choices=sorted(BLOCKS))
    running = sub.add_parser("run")
    running.add_argument("blocks", nargs="*",
                         help=f"blocks whose tables run, of {', '.join(BLOCKS)} (default: all)")
    running.add_argument("-j", type=int, default=len(os.sched_getaffinity(0)))
    running.add_argument("--record", action="store_true",
                         help="write each result into the table's result column")
    args = parser.parse_args()
    return draw(args) if args.cmd == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
