#!/usr/bin/env python3
"""Build and run the cocotb tests on Verilator, in parallel, on fixed seeds.

Each test_*.py of tests/unit, tests/top and each block's folder starts with
a literal ``BUILD = {...}`` dict: toplevel, sources (paths or .f lists), and
optionally parameters, defines, variants ([{"name", "parameters"}]) and
timeout_s.
With --coverage every build also gets Verilator line and user coverage, the
cover-point bind modules tests/cover/<unit>_cover.sv of the units it contains,
and writes coverage.dat in its build folder. A filter JOB::CASE[,CASE]
runs only the named cases of that job. A job that outlives its wall-clock
limit is ended with its whole process group, the simulator included.
Jobs with the same build (toplevel, sources, parameters, defines, build
arguments, coverage on or off) share one Verilator build in shared/<digest>,
the digest also covering the sources' and headers' content and the tool
versions; a lock lets one job build it while the others wait, and a build
that failed in this run fails every job that needs it. Each job keeps its
own folder (build_dir_of) for its build.log copy, sim.log, results.xml and
coverage.dat. The C++ compiles go through ccache, its cache in the build
folder; CI (CI set) fails without ccache. A run of every job removes the
shared builds that no job used.
Each run removes manifest.json next to the builds when it starts and
writes it when it ends: coverage on or off, the filters, each job run
(all its cases or not, its result, its coverage.dat and that file's
digest), the digest of every file of rtl/ and tests/ at the start, and
the files that changed during the run. tests/cover/coverage.py reuses the
data of a complete run of the tree as it is.
"""
import argparse
import ast
import concurrent.futures
import fcntl
import hashlib
import json
import os
import pathlib
import resource
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
# tests/dht and tests/a429 are not in the suite as folders: their target
# benches need far more simulation time than CI has (README, known issues).
TEST_DIRS = [ROOT / "tests" / folder for folder in ("unit", "top", "spi", "i2c")]
# Single test files of those two folders that are in the suite: short ones,
# none of the target measurements.
TEST_FILES = ([ROOT / "tests" / "dht" / name for name in ("test_dht_line_filter.py",
                                                       "test_dht_lone_pulse.py")]
              + [ROOT / "tests" / "a429" / name for name in ("test_a429_word_rx.py",
                                                          "test_a429_word_rx_gap.py",
                                                          "test_a429_gap_ref.py",
                                                          "test_a429_held.py")])
KNOWN = ROOT / "tests" / "known_failures.txt"
# OT_BUILD_DIR moves the builds, so that several checkouts or runs can share a machine.
BUILD_ROOT = pathlib.Path(os.environ.get("OT_BUILD_DIR", ROOT / "build")) / "test"
MANIFEST = BUILD_ROOT / "manifest.json"
SHARED = BUILD_ROOT / "shared"
# The compiler cache lives in the build folder (CI has an empty HOME);
# OT_CCACHE_DIR lets the mutation copies use the cache of the tree they copy.
CCACHE_DIR = pathlib.Path(os.environ.get("OT_CCACHE_DIR", BUILD_ROOT.parent / "ccache"))
INCLUDES = [ROOT / "rtl" / "common", ROOT / "tests" / "common"]
# Random initial state in every flop and X-assignment; assertions on.
VERILATOR_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique",
                  "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2"]
COVER_DIR = ROOT / "tests" / "cover"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
# Coverage builds and runs are slower: their wall-clock limits are scaled,
# and OT_TIMEOUT_FACTOR scales them further on a loaded machine.
COVERAGE_TIMEOUT_FACTOR = 4
TIMEOUT_FACTOR = float(os.environ.get("OT_TIMEOUT_FACTOR", "1"))


def coverage_on():
    """Set by --coverage and inherited by the per-test child processes."""
    return os.environ.get("OT_COVERAGE") == "1"


def sha256(path):
    return hashlib.sha256(path.read_bytes()).hexdigest()


def tree_digests():
    """Digest of every file of rtl/ and tests/: what the builds and benches read."""
    return {str(path.relative_to(ROOT)): sha256(path)
            for top in ("rtl", "tests") for path in sorted((ROOT / top).rglob("*"))
            if path.is_file() and "__pycache__" not in path.parts}


def build_dir_of(stem, variant):
    """The build and run folder of one job: test file stem and variant."""
    return BUILD_ROOT / f"{stem}.{variant}"


def read_build(path):
    tree = ast.parse(path.read_text(), str(path))
    for node in tree.body:
        if isinstance(node, ast.Assign) and any(
                isinstance(t, ast.Name) and t.id == "BUILD" for t in node.targets):
            return ast.literal_eval(node.value)
    raise SystemExit(f"{path.relative_to(ROOT)}: no BUILD dict")


def expand_sources(entries):
    out = []
    for entry in entries:
        path = ROOT / entry
        if path.suffix == ".f":
            for line in path.read_text().splitlines():
                line = line.split("//")[0].strip()
                if line and not line.startswith("+"):
                    out.append(str((path.parent / line).resolve()))
        else:
            out.append(str(path))
    return out


def jobs(filters):
    """(path, variant, name) of the jobs whose name contains a filter; a
    filter JOB::CASE[,CASE] names whole jobs and runs only those cases."""
    found = []
    paths = [path for test_dir in TEST_DIRS for path in sorted(test_dir.glob("test_*.py"))]
    for path in paths + TEST_FILES:
        build = read_build(path)
        for variant in build.get("variants", [{"name": "default"}]):
            name = f"{path.stem}:{variant['name']}"
            if not filters or any(f.partition("::")[0] in name for f in filters):
                found.append((path, variant["name"], name))
    return found


def case_filter(name, filters):
    """Regex of the cases to run in job ``name``, or None for all of them."""
    cases = set()
    for f in filters:
        job, sep, listed = f.partition("::")
        if job in name:
            if not sep:
                return None
            cases.update(c for c in listed.split(",") if c)
    # cocotb matches the regex against module.case.
    return r"^(.*\.)?(" + "|".join(sorted(cases)) + ")$" if cases else None


def build_spec(path, variant_name):
    """Everything a job's Verilator build is made from, but file contents."""
    build = read_build(path)
    variant = next(v for v in build.get("variants", [{"name": "default"}])
                   if v["name"] == variant_name)
    params = dict(build.get("parameters", {}))
    params.update(variant.get("parameters", {}))
    sources = expand_sources(build["sources"])
    build_args = VERILATOR_ARGS + build.get("build_args", [])
    if coverage_on():
        # Each unit's cover module is bound into it wherever the unit is built.
        units = {pathlib.Path(src).stem for src in sources}
        sources += [str(cover) for cover in sorted(COVER_DIR.glob("*_cover.sv"))
                    if cover.stem[:-len("_cover")] in units]
        build_args += COVERAGE_ARGS
    return {"toplevel": build["toplevel"], "sources": sources, "parameters": params,
            "defines": build.get("defines", {}), "includes": [str(inc) for inc in INCLUDES],
            "build_args": build_args}


def build_digest(spec):
    """Digest of a build's spec, tool versions and the content of its
    sources and of every header its include folders hold."""
    import cocotb
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True,
                             check=True).stdout
    digest = hashlib.sha256(json.dumps([spec, version, cocotb.__version__],
                                       sort_keys=True).encode())
    headers = sorted(str(path) for inc in INCLUDES for path in inc.iterdir()
                     if path.suffix in (".sv", ".svh", ".v", ".vh"))
    for name in spec["sources"] + headers:
        digest.update(name.encode() + b"\0" + pathlib.Path(name).read_bytes())
    return digest.hexdigest()[:20]


def shared_build(runner, spec, folder):
    """Builds the job's shared folder unless it is built already; a build
    that failed in this run (OT_RUN_ID) is not tried again."""
    SHARED.mkdir(parents=True, exist_ok=True)
    with open(folder.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        done, failed = folder / "build.ok", folder / "build.failed"
        if done.exists():
            return
        if failed.exists() and failed.read_text() == os.environ.get("OT_RUN_ID", ""):
            raise SystemExit(f"the build failed in another job of this run: {folder}/build.log")
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        try:
            runner.build(sources=spec["sources"], hdl_toplevel=spec["toplevel"],
                         parameters=spec["parameters"], defines=spec["defines"],
                         includes=spec["includes"], build_args=spec["build_args"],
                         build_dir=folder, always=True, log_file=folder / "build.log")
        except BaseException:
            failed.write_text(os.environ.get("OT_RUN_ID", ""))
            raise
        done.write_text(json.dumps(spec, indent=1))


def cpu_seconds():
    """User and system time of this process's finished children."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def run_one(path_str, variant_name):
    """Runs inside a child process: build (or take the shared build of) and
    simulate one test variant."""
    from cocotb_tools.runner import get_runner
    path = pathlib.Path(path_str)
    spec = build_spec(path, variant_name)
    build_dir = build_dir_of(path.stem, variant_name)
    seed = zlib.crc32(f"{path.stem}:{variant_name}".encode()) & 0x7FFFFFFF
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if coverage_on():
        plusargs.append(f"+verilator+coverage+file+{build_dir / 'coverage.dat'}")
    runner = get_runner("verilator")
    shared = SHARED / build_digest(spec)
    # The job's folder names its build and holds a copy of the build's log.
    (build_dir / "shared_build.txt").write_text(f"{shared}\n")
    try:
        shared_build(runner, spec, shared)
    finally:
        if (shared / "build.log").exists():
            shutil.copyfile(shared / "build.log", build_dir / "build.log")
    built = cpu_seconds()
    pythonpath = os.pathsep.join([str(ROOT / "tests"), str(path.parent),
                                  os.environ.get("PYTHONPATH", "")])
    runner.test(test_module=path.stem, hdl_toplevel=spec["toplevel"],
                hdl_toplevel_lang="verilog", test_dir=path.parent, build_dir=shared, seed=seed,
                test_filter=os.environ.get("OT_TEST_CASES") or None,
                plusargs=plusargs,
                extra_env={"PYTHONPATH": pythonpath,
                           "OT_TEST_VARIANT": variant_name,
                           "OT_TEST_PARAMS": repr(spec["parameters"])},
                results_xml=str(build_dir / "results.xml"),
                log_file=build_dir / "sim.log")
    print(f"CPU time: build {built:.1f} s (none if it was built already), "
          f"run {cpu_seconds() - built:.1f} s")


LIVE = set()  # children running now, each the leader of its own group


def kill_group(proc):
    """Ends every process of the child's group and reaps the child."""
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    proc.wait()


def on_signal(number, _frame):
    """A run that is stopped ends its children's groups too: they are in
    sessions of their own and would not see the signal."""
    for proc in list(LIVE):
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + number)


def launch(job, cases=None):
    path, variant, name = job
    build_dir = build_dir_of(path.stem, variant)
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    for stale in (results, build_dir / "coverage.dat", build_dir / "build.log",
                  build_dir / "shared_build.txt"):
        if stale.exists():
            stale.unlink()
    timeout = read_build(path).get("timeout_s", 600) * TIMEOUT_FACTOR
    if coverage_on():
        timeout *= COVERAGE_TIMEOUT_FACTOR
    with open(build_dir / "run.log", "w") as log:
        # The child leads a session of its own, so that a time-out ends its
        # whole process group: the simulator and compilers as well.
        env = dict(os.environ, OT_TEST_CASES=cases or "")
        proc = subprocess.Popen([sys.executable, __file__, "--one", str(path), variant],
                                stdout=log, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
        LIVE.add(proc)
        try:
            status = f"exit {proc.wait(timeout=timeout)}"
        except subprocess.TimeoutExpired:
            kill_group(proc)
            status = f"wall-clock time-out after {timeout} s"
        except BaseException:
            kill_group(proc)
            raise
        finally:
            LIVE.discard(proc)
    cases = []
    if results.exists():
        for case in ET.parse(results).getroot().iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            cases.append((f"{name}::{case.get('name')}", failed))
    if not cases:
        cases.append((f"{name}::(build or run)", True))
    return name, status, cases, build_dir


def known_failures():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def use_ccache():
    """Verilator's makefiles put OBJCACHE before every compile. Without
    ccache a CI run fails and a local run goes on uncached."""
    if shutil.which("ccache") is None:
        if os.environ.get("CI"):
            raise SystemExit("ccache not found: CI installs it (.ci/run)")
        print("ccache not found: Verilator's C++ is compiled without a cache")
        os.environ["OBJCACHE"] = ""
        return
    # The larger builds include a precompiled header, which ccache caches only
    # with these sloppiness settings; Verilator writes every header before
    # the compiles start, so their times can be ignored.
    os.environ.update(OBJCACHE="ccache", CCACHE_DIR=str(CCACHE_DIR),
                      CCACHE_SLOPPINESS="pch_defines,time_macros,"
                                        "include_file_mtime,include_file_ctime")


def schedule(todo):
    """The first job of each build first, then the others, so that jobs
    rarely wait for a build another job is making."""
    seen, first, rest = set(), [], []
    for job in todo:
        key = json.dumps(build_spec(job[0], job[1]), sort_keys=True)
        (rest if key in seen else first).append(job)
        seen.add(key)
    return first + rest


def prune_shared(todo):
    """After a run of every job: removes the shared builds none of them used."""
    used = set()
    for path, variant, _ in todo:
        named = build_dir_of(path.stem, variant) / "shared_build.txt"
        if named.exists():
            used.add(pathlib.Path(named.read_text().strip()).name)
    for entry in SHARED.iterdir() if SHARED.exists() else []:
        if entry.name.split(".")[0] not in used:
            shutil.rmtree(entry) if entry.is_dir() else entry.unlink()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("filters", nargs="*",
                        help="substrings of test names; JOB::CASE[,CASE] runs only those cases")
    parser.add_argument("-j", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover-point coverage (coverage.dat per test)")
    parser.add_argument("--one", nargs=2, help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.coverage:
        os.environ["OT_COVERAGE"] = "1"
    if args.one:
        run_one(*args.one)
        return 0
    for number in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(number, on_signal)
    todo = jobs(args.filters)
    if not todo:
        print("no test matched")
        return 1
    use_ccache()
    os.environ["OT_RUN_ID"] = f"{os.getpid()}.{time.time()}"
    known = known_failures()
    passed = failed = known_failed = 0
    MANIFEST.unlink(missing_ok=True)
    start, digests = time.time(), tree_digests()
    manifest = {"start": start, "coverage": coverage_on(), "filters": args.filters,
                "jobs": {}, "files": digests}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        for name, status, cases, build_dir in pool.map(
                lambda job: launch(job, case_filter(job[2], args.filters)), schedule(todo)):
            bad_cases = [case for case, bad in cases if bad]
            dat = build_dir / "coverage.dat"
            manifest["jobs"][name] = {
                "result": "failed" if set(bad_cases) - set(known) else
                          "known failure" if bad_cases else "passed",
                "status": status, "all_cases": case_filter(name, args.filters) is None,
                "coverage_dat": str(dat),
                "coverage_sha256": sha256(dat) if dat.exists() else None}
            for case, bad in cases:
                if bad and case in known:
                    known_failed += 1
                    print(f"KNOWN {case}  ({known[case]})")
                elif bad:
                    failed += 1
                    print(f"FAIL  {case}  [{status}; logs in {build_dir}]")
                else:
                    passed += 1
                    note = "  (listed as known failing: now passes)" if case in known else ""
                    print(f"PASS  {case}{note}")
    if not args.filters:
        prune_shared(todo)
    now = tree_digests()
    manifest["changed_during_run"] = sorted(name for name in digests.keys() | now.keys()
                                            if digests.get(name) != now.get(name))
    MANIFEST.parent.mkdir(parents=True, exist_ok=True)
    MANIFEST.with_suffix(".tmp").write_text(json.dumps(manifest, indent=1))
    MANIFEST.with_suffix(".tmp").replace(MANIFEST)
    if known_failed:
        print(f"{known_failed} known failures, listed in the README")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
