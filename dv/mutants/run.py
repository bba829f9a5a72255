#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the RTL and runs its catching test."""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

BENCHES = {
    "top": ("dv/tb/tb.f", "coc_tb_top", True),
    "eye": ("dv/unit/eye_tb.f", "coc_eye_tb", False),
    "cmp": ("dv/unit/cmp_tb.f", "coc_cmp_tb", False),
    "sched": ("dv/unit/sched_tb.f", "coc_sched_tb", False),
    "track": ("dv/unit/track_tb.f", "coc_track_tb", False),
}

SIM_FLAGS = ["--binary", "--timing", "--assert", "-O2", "-Wno-fatal", "--x-assign", "unique",
             "--x-initial", "unique", "-CFLAGS", "-O1"]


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


def run(row, build, jobs):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    (work / "rtl").parent.mkdir(parents=True, exist_ok=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(ROOT / "dv", work / "dv", symlinks=True)
    shutil.copytree(ROOT / "sw", work / "sw")
    problem = apply(row, work / "rtl")
    if problem:
        return row, problem
    bench, *args = row["test"].split()
    filelist, top, needs_rtl_list = BENCHES[bench.split("_")[0]]
    env = dict(os.environ, COC_ROOT=str(work))
    command = ["verilator", *SIM_FLAGS, "--build-jobs", str(jobs)]
    if needs_rtl_list:
        command += ["-f", "rtl/coc.f"]
    command += ["-f", filelist, "--top-module", top, "-Mdir", "obj", "-o", "sim"]
    built = subprocess.run(command, cwd=work, env=env, capture_output=True, text=True)
    if built.returncode != 0:
        return row, "does not build"
    try:
        result = subprocess.run([str(work / "obj" / "sim"), *args, f"+log_dir={work}"], cwd=work,
                                capture_output=True,
                                text=True, timeout=900)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out, not a kill)"
    if "TEST PASSED" in output and "TEST FAILED" not in output and result.returncode == 0:
        return row, "survived"
    return row, "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--units", default="", help="comma-separated file prefixes to run")
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--ci", action="store_true", help="only the rows marked for CI")
    parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    options = parser.parse_args()

    rows = read_table(Path(options.table))
    if options.units:
        prefixes = tuple(options.units.split(","))
        rows = [row for row in rows if row["file"].startswith(prefixes)]
    if options.ids:
        wanted = set(options.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if options.ci:
        rows = [row for row in rows if row.get("ci", "").startswith("yes")]
    if not rows:
        print("no mutant selected")
        return 1
    build = Path(options.build)
    build.mkdir(parents=True, exist_ok=True)
    jobs = max(1, (os.cpu_count() or 2) // options.parallel)

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(options.parallel) as pool:
        for row, verdict in pool.map(lambda r: run(r, build, jobs), rows):
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{verdict}")
            if verdict != "killed":
                failures += 1
    killed = len(rows) - failures
    print(f"{killed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
