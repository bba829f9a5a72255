#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the RTL and runs its catching test."""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

BENCHES = {
    "top": ("dv/tb/tb.f", "coc_tb_top", True),
    "eye": ("dv/unit/eye_tb.f", "coc_eye_tb", False),
    "cmp": ("dv/unit/cmp_tb.f", "coc_cmp_tb", False),
    "sched": ("dv/unit/sched_tb.f", "coc_sched_tb", False),
    "track": ("dv/unit/track_tb.f", "coc_track_tb", False),
}

# The Makefile passes the flags of its default benches, which carry coverage,
# so that a mutant build starts from their compiler cache
SIM_FLAGS = os.environ.get(
    "VL_MUTANT_FLAGS",
    "--binary --timing --assert -O2 -Wno-fatal --x-assign unique --x-initial unique -CFLAGS -O1 "
    "--coverage-line --coverage-user").split()


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "file", "line", "kind", "old", "new", "test", "ci"], fields)))
    return rows


def apply(row, rtl):
    path = rtl / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"].strip()]
    if not hits:
        return "line gone"
    index = min(hits, key=lambda i: abs(i + 1 - number))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip() + "\n"
    path.write_text("".join(lines))
    return None


def compiler_cache(build):
    # Every mutant of a bench compiles the same testbench and runtime files,
    # so a ccache folder turns most of each mutant build into cache hits. The
    # Makefile names the folder that its default bench builds have filled.
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.setdefault("CCACHE_DIR", str(build / "ccache"))
        env.update(OBJCACHE="ccache", CCACHE_NOHASHDIR="1",
                   CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                     "include_file_ctime,locale")
    return env


def locate(row, rtl):
    # Line of the copy of the old text that apply() would mutate, or None
    path = rtl / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"].strip()]
    return min(hits, key=lambda i: abs(i - int(row["line"]))) if hits else None


def check(rows):
    # Rows whose line is gone leave the table, and draw.sh adds as many new
    # rows of the same class
    gone = 0
    for row in rows:
        found = locate(row, ROOT / "rtl")
        if found is None:
            gone += 1
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['kind']}\tline gone")
        elif found != int(row["line"]):
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['kind']}\tnow at line {found}")
    print(f"{len(rows) - gone} rows in place, {gone} gone")
    return 1 if gone else 0


def workspace(work, row=None):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for shared in ("dv", "sw"):
        (work / shared).symlink_to(ROOT / shared)
    return apply(row, work / "rtl") if row else None


def build(work, bench, env, jobs):
    # Source paths stay relative, because Verilator writes them into the
    # generated code, which must be the same in every folder to hit the cache
    filelist, top, needs_rtl_list = BENCHES[bench.split("_")[0]]
    env = dict(env, COC_ROOT=".")
    # One C++ file per generated file, not grouped by build job, so that a
    # mutant recompiles only the files its line changes
    command = ["verilator", *SIM_FLAGS, "--build-jobs", str(jobs), "--output-groups", "0"]
    if needs_rtl_list:
        command += ["-f", "rtl/coc.f"]
    command += ["-f", filelist, "--top-module", top, "-Mdir", "obj", "-o", "sim"]
    with open(work / "build.log", "w") as log:
        built = subprocess.run(command, cwd=work, env=env, stdout=log, stderr=subprocess.STDOUT)
    return built.returncode == 0


def run(row, build_dir, env, jobs):
    start = time.time()
    work = build_dir / row["id"]
    problem = workspace(work, row)
    if problem:
        return row, problem, time.time() - start
    bench, *args = row["test"].split()
    if not build(work, bench, env, jobs):
        return row, "does not build", time.time() - start
    try:
        with open(work / "test.log", "w") as log:
            result = subprocess.run([str(work / "obj" / "sim"), *args, f"+log_dir={work}",
                                     f"+verilator+coverage+file+{work / 'coverage.dat'}"],
                                    cwd=work, stdout=log, stderr=subprocess.STDOUT, timeout=900)
        output = (work / "test.log").read_text(errors="replace")
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out, not a kill)", time.time() - start
    if "TEST PASSED" in output and "TEST FAILED" not in output and result.returncode == 0:
        return row, "survived", time.time() - start
    return row, "killed", time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--units", default="", help="comma-separated file prefixes to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="compile and simulation jobs in all")
    parser.add_argument("--ci", action="store_true", help="only the rows marked for CI")
    parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    parser.add_argument("--check", action="store_true",
                        help="only report rows whose line moved or is gone")
    options = parser.parse_args()

    rows = read_table(Path(options.table))
    if options.check:
        return check(rows)
    if options.units:
        prefixes = tuple(options.units.split(","))
        rows = [row for row in rows if row["file"].startswith(prefixes)]
    if options.ids:
        wanted = set(options.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]

    # Proved and waived rows have no catching test to run
    settled = [row for row in rows if row.get("ci", "").startswith(("proved", "waived"))]
    for row in settled:
        print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['ci'].split(':')[0]}, not run")
    rows = [row for row in rows if row not in settled]
    if options.ci:
        rows = [row for row in rows if row.get("ci", "").startswith("yes")]
    if not rows:
        print("no mutant selected")
        return 1
    build_dir = Path(options.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    env = compiler_cache(build_dir)
    jobs = max(1, options.jobs)

    # One unmutated build of each bench fills the compiler cache with every
    # job, then the mutants build side by side. Each mutant build gets two
    # jobs, because a row whose line changes the generated header misses the
    # cache in every file and would otherwise leave a core idle when it is
    # the last one left.
    benches = sorted({row["test"].split()[0] for row in rows})
    if "OBJCACHE" not in env:
        print("ccache not found, every mutant compiles in full")
    for bench in benches if "OBJCACHE" in env else []:
        start = time.time()
        workspace(build_dir / f"warm_{bench}")
        if not build(build_dir / f"warm_{bench}", bench, env, jobs):
            print(f"unmutated {bench} bench does not build, see warm_{bench}/build.log")
            return 1
        print(f"unmutated {bench} bench built in {time.time() - start:.0f} s", flush=True)

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for row, verdict, seconds in pool.map(lambda r: run(r, build_dir, env, min(2, jobs)), rows):
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{verdict}\t{seconds:.0f} s",
                  flush=True)
            if verdict != "killed":
                failures += 1
    killed = len(rows) - failures
    print(f"{killed} killed, {failures} not killed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
