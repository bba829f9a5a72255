#!/usr/bin/env python3
"""Proves a mutant row equivalent to the original module with a SymbiYosys miter."""
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import ROOT, apply, read_table  # noqa: E402

# Proof build of the Makefile, applied to whichever of these the module has
PROOF_PARAMS = {"NumSubch": 2, "NumNibbles": 2, "NumRanks": 1, "CodeWidth": 4}

# Rows proved at a parent module, because the mutated module shows a register
# at its ports that the parent reads only with its valid flag
SCOPE = {"M08": "coc_track.sv"}

# Both copies start from the same state, every register zero, and share every
# input, reset included, so the solver may reset them at any cycle. The miter
# asserts that every output matches in every cycle.
YOSYS_SCRIPT = """\
read_slang -D SYNTHESIS -f coc.f {params} --top {module}
proc
flatten
design -stash gold
read_slang -D SYNTHESIS -f coc.f {mutant_file} {params} --top {module}_mutant
proc
flatten
design -stash gate
design -copy-from gold -as {module} {module}
design -copy-from gate -as {module}_mutant {module}_mutant
memory -nomap
memory_map
opt_clean
async2sync
setundef -zero -undriven -init
opt -fast
miter -equiv -flatten -make_assert -ignore_gold_x {module} {module}_mutant miter
hierarchy -top miter
opt -fast
write_rtlil miter.il
"""

SBY_SCRIPT = """\
[options]
mode prove
timeout {timeout}

[engines]
abc pdr

[script]
read_rtlil miter.il
prep -top miter

[files]
miter.il
"""


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return match.group(1)


def prove(row, build, timeout):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    rtl = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl)

    # Mutated copy of the one file, under a module name of its own
    source = rtl / row["file"]
    module = module_of(source)
    mutant_dir = work / "mutant"
    mutant_dir.mkdir()
    shutil.copy(source, mutant_dir / row["file"])
    problem = apply(row, mutant_dir)
    if problem:
        return f"ERROR {problem}"
    text = (mutant_dir / row["file"]).read_text()
    (mutant_dir / row["file"]).unlink()
    text = re.sub(rf"\bmodule\s+{module}\b", f"module {module}_mutant", text, count=1)
    mutant_files = [mutant_dir / f"{module}_mutant.sv"]
    mutant_files[0].write_text(text)
    if row["id"] in SCOPE:
        inner = module
        source = rtl / SCOPE[row["id"]]
        module = module_of(source)
        text = source.read_text()
        text = re.sub(rf"\bmodule\s+{module}\b", f"module {module}_mutant", text, count=1)
        text = re.sub(rf"^(\s*){inner}\b", rf"\1{inner}_mutant", text, flags=re.MULTILINE)
        mutant_files.append(mutant_dir / f"{module}_mutant.sv")
        mutant_files[1].write_text(text)
    mutant_file = " ".join(str(path) for path in mutant_files)

    header = source.read_text().split(f"module {module}", 1)[1]
    params = " ".join(f"-G {name}={value}" for name, value in PROOF_PARAMS.items()
                      if re.search(rf"parameter\s+int\s+unsigned\s+{name}\b", header))
    (work / "miter.ys").write_text(YOSYS_SCRIPT.format(mutant_file=mutant_file, params=params,
                                                      module=module))
    env = {"COC_ROOT": str(work), "TMPDIR": "/tmp", "PATH": subprocess.os.environ["PATH"]}
    shutil.copy(ROOT / "rtl/coc.f", work / "coc.f")
    built = subprocess.run(["yosys", "-q", "-l", "miter.log", "-s", "miter.ys"], cwd=work, env=env,
                           capture_output=True, text=True)
    if built.returncode != 0:
        return "ERROR miter does not build, see miter.log"
    (work / "miter.sby").write_text(SBY_SCRIPT.format(timeout=timeout))
    subprocess.run(["sby", "-f", "miter.sby"], cwd=work, env=env, capture_output=True, text=True)
    status = work / "miter" / "status"
    return status.read_text().split()[0] if status.exists() else "ERROR no status"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/equiv"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("ids", nargs="+")
    options = parser.parse_args()

    rows = {row["id"]: row for row in read_table(Path(options.table))}
    build = Path(options.build)
    build.mkdir(parents=True, exist_ok=True)
    failures = 0
    for name in options.ids:
        if name not in rows:
            print(f"{name}\tERROR not in the table")
            failures += 1
            continue
        start = time.time()
        verdict = prove(rows[name], build, options.timeout)
        print(f"{name}\t{rows[name]['file']}\t{verdict}\t{time.time() - start:.0f} s", flush=True)
        if verdict != "PASS":
            failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
