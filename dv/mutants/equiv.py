#!/usr/bin/env python3
"""Proves mutant rows equivalent to the original module with SymbiYosys."""
import argparse
import concurrent.futures
import json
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

# How each row is proved. Both copies share every input, and the proof has
# two checks, each a SymbiYosys run with the bitwuzla solver. From reset, a
# bounded check shows that the outputs match in every cycle and that every
# register matches from `settle` cycles after reset onwards. The step check
# cuts every register into a state input and a next-state output, and shows
# that from matching registers, with reset released, the outputs and the
# next registers match. Together they are an induction over any input
# sequence, since a later reset starts the first check again. Registers
# without a reset start equal and are held equal in every cycle. A register
# listed under `relax` only has to match while its guard register on the
# original copy is set. An entry under `assume` holds one struct field of an
# input port low from reset up to a cycle, and the invariant that allows this
# is an entry of INVARIANTS with a proof of its own. A row with a `scope` is
# proved at that parent module of the mutated one.
PROOFS = {
    # The default is overwritten whenever any subchannel is eligible, and
    # every reader of the candidate index is gated by its valid flag.
    "M17": {"settle": 0, "relax": {"candidate_q": "candidate_valid_q"}},
    # The first registered budget left after reset only reaches the slice
    # limit while the credited deficit is still its reset zero, which holds
    # the limit at zero either way.
    "M21": {"settle": 2},
    # The first sum after reset only reaches the eligibility flags, which
    # are low while the engine is disabled.
    "M26": {"settle": 2, "assume": [("glb_cfg_i", "engine_enable_after_reset")]},
    # One bogus result enters the write-drift pipeline after reset. It is
    # dropped at the next stage while tracking is disabled, and the data
    # registers it loads are read only under their valid flag. Proved at
    # coc_track, whose page settings carry the tracking enables.
    "M08": {"settle": 2, "scope": "coc_track.sv",
            "relax": {name: "u_wdrift.want_valid_q" for name in
                      ("u_wdrift.want_tag_q", "u_wdrift.want_nibble_q", "u_wdrift.want_q",
                       "u_wdrift.want_applied_q")},
            "assume": [("page_cfg_i", "track_enable_after_reset")]},
    # The stream nibble is read only while a stream runs, and a stream starts
    # at nibble zero.
    "M22": {"settle": 0, "relax": {"stream_nibble_q": "stream_active_q",
                                    "stream_last": "stream_active_q"}},
}

# Invariants that a row assumes, each proved on the module that drives it:
# one field of a configuration struct, in every element of the port, stays
# low for the first cycles after reset. coc_regs may set the engine enable
# only after its initialization sweep, and a tracking enable only by an APB
# write, which stretches through that sweep. A bounded check from reset to
# that cycle decides the property, because it speaks of those cycles only.
INVARIANTS = {
    "engine_enable_after_reset": {"file": "coc_regs.sv", "port": "glb_cfg_o",
                                  "type": "glb_cfg_t", "field": "engine_enable", "cycles": 3},
    "track_enable_after_reset": {"file": "coc_regs.sv", "port": "page_cfg_o",
                                 "type": "page_cfg_t", "field": "track_enable", "cycles": 3},
}

READ_SCRIPT = """\
read_slang -D SYNTHESIS -f coc.f {extra} {params} --top {top}
proc
flatten
memory -nomap
memory_map
opt_clean
"""

# Gold and mutant copies, then two netlists: one with every register shown
# at an output for the check from reset, and one with every register cut into
# a state input and a next-state output for the step check
MITER_SCRIPT = """\
write_json gold_ports.json
tee -q -o unreset.txt select -list t:$dff %co:+[Q] t:$dff %d w:* %i
rename {module} gold
design -stash gold
{read_mutant}rename {module}_mutant gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff
async2sync
setundef -zero -undriven
opt -fast
write_json settle.json
write_rtlil settle.il

design -reset
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_dff -nodffe -nosdff
splitnets -driver
expose -evert-dff
opt_clean
select -assert-none t:$dff t:$dffe t:$adff t:$adffe t:$aldff t:$aldffe t:$sdff t:$sdffe t:$dffsr t:$dlatch t:$mem*
setundef -zero -undriven
opt -fast
write_json step.json
write_rtlil step.il
"""

INVARIANT_SCRIPT = READ_SCRIPT + """\
async2sync
setundef -zero -undriven
opt -fast
rename {module} design_under_proof
write_json design.json
write_rtlil design.il
"""

SBY_SCRIPT = """\
[options]
mode bmc
depth {depth}
timeout {timeout}

[engines]
smtbmc bitwuzla

[script]
read_rtlil {netlist}
read_verilog -sv -formal {harness}
prep -top harness
flatten

[files]
{netlist}
{harness}
"""


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return match.group(1)


def params_of(source, module):
    header = source.read_text().split(f"module {module}", 1)[1]
    return " ".join(f"-G {name}={value}" for name, value in PROOF_PARAMS.items()
                    if re.search(rf"parameter\s+int\s+unsigned\s+{name}\b", header))


def ports_of(path, module):
    ports = json.loads(path.read_text())["modules"][module]["ports"]
    return {name: (port["direction"], len(port["bits"])) for name, port in ports.items()}


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


PROBE = """\
module coc_field_probe
  import coc_pkg::*;
(
  output {type} value_o
);
  always_comb begin
    value_o = '0;
    value_o.{field} = '1;
  end
endmodule
"""


def field_bits(work, spec, port_width):
    # Bits of one struct field in every element of a packed array port,
    # read off a probe module that sets only that field
    probe = work / "probe"
    probe.mkdir(exist_ok=True)
    (probe / "probe.sv").write_text(PROBE.format(type=spec["type"], field=spec["field"]))
    script = ("read_slang -f coc.f probe/probe.sv --top coc_field_probe\nproc\nopt\n"
              "write_json probe/probe.json\n")
    if not yosys(work, script, "probe/yosys.log"):
        raise LookupError(f"no field {spec['field']} in {spec['type']}")
    bits = json.loads((probe / "probe.json").read_text())["modules"]["coc_field_probe"][
        "ports"]["value_o"]["bits"]
    width = len(bits)
    offsets = [index for index, bit in enumerate(bits) if bit == "1"]
    if not offsets or port_width % width:
        raise LookupError(f"{spec['type']}.{spec['field']} does not fit the port")
    return [element * width + offset for element in range(port_width // width)
            for offset in offsets]


def yosys(work, script, log="yosys.log"):
    (work / "prove.ys").write_text(script)
    env = {"COC_ROOT": str(work), "TMPDIR": "/tmp", "PATH": subprocess.os.environ["PATH"]}
    built = subprocess.run(["yosys", "-q", "-l", log, "-s", "prove.ys"], cwd=work,
                           env=env, capture_output=True, text=True)
    return built.returncode == 0


def sby(work, name, netlist, depth, timeout):
    (work / f"{name}.sby").write_text(SBY_SCRIPT.format(depth=depth, timeout=timeout,
                                                        netlist=netlist,
                                                        harness=f"{name}.sv"))
    subprocess.run(["sby", "-f", f"{name}.sby"], cwd=work, capture_output=True, text=True)
    status = work / name / "status"
    return status.read_text().split()[0] if status.exists() else "ERROR no status"


def counter(limit):
    # Cycles since reset, zero in the first cycle with reset released
    return (f"  reg [3:0] since_reset = 4'd0;\n"
            f"  always @(posedge in_clk) begin\n"
            f"    if (!in_rst) since_reset <= 4'd0;\n"
            f"    else if (since_reset < 4'd{limit}) since_reset <= since_reset + 4'd1;\n"
            f"  end\n"
            f"  reg started = 1'b0;\n"
            f"  always @(posedge in_clk) started <= 1'b1;\n")


def v(name):
    return escaped(name).strip() + (" " if escaped(name) != name else "")


def instance(module, label, ports, inputs, outputs, rename=None):
    rename = rename or {}
    lines = [f"    .{v(name)}({v(rename.get(name, name))})" for name in inputs]
    lines += [f"    .{v(name)}({v(label + '_' + name)})" for name in outputs]
    wires = [f"  wire [{ports[name][1] - 1}:0] {v(label + '_' + name)};" for name in outputs]
    return "\n".join(wires) + f"\n  {module} u_{label} (\n" + ",\n".join(lines) + "\n  );"


def harness(inputs, ports, body):
    lines = ["module harness ("]
    lines.append(",\n".join(f"  input [{ports[name][1] - 1}:0] {v(name)}" for name in inputs))
    lines.append(");")
    lines.append(body)
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def unique(state, short):
    if short in state:
        return short
    names = [name for name in state if name.split(".")[-1] == short]
    if len(names) != 1:
        raise LookupError(f"register {short} found {len(names)} times")
    return names[0]


def relaxed(state, relax):
    # A register that the netlist shows under two names, because one wire
    # aliases the other at the proof build, is listed under both, and a name
    # that one netlist lacks is skipped
    guards = {}
    for reg, guard in relax.items():
        try:
            guards[unique(state, reg)] = unique(state, guard)
        except LookupError:
            continue
    if relax and not guards:
        raise LookupError(f"none of the registers {', '.join(relax)} found")
    return guards


def prove_row(row, build, timeout):
    spec = PROOFS.get(row["id"])
    if spec is None:
        return "ERROR no proof for this row"
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copy(ROOT / "rtl/coc.f", work / "coc.f")

    # Mutated copy of the one file, under a module name of its own
    source = work / "rtl" / row["file"]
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
    (mutant_dir / f"{module}_mutant.sv").write_text(text)
    mutant_files = [f"mutant/{module}_mutant.sv"]

    # A row proved at a parent module gets a renamed parent that holds the
    # mutated copy
    if "scope" in spec:
        inner = module
        source = work / "rtl" / spec["scope"]
        module = module_of(source)
        text = source.read_text()
        text = re.sub(rf"\bmodule\s+{module}\b", f"module {module}_mutant", text, count=1)
        text, count = re.subn(rf"^(\s*){inner}\b", rf"\1{inner}_mutant", text,
                              flags=re.MULTILINE)
        if count != 1:
            return f"ERROR {inner} instantiated {count} times in {spec['scope']}"
        (mutant_dir / f"{module}_mutant.sv").write_text(text)
        mutant_files.append(f"mutant/{module}_mutant.sv")

    params = params_of(source, module)
    read_mutant = READ_SCRIPT.format(extra=" ".join(mutant_files), params=params,
                                     top=f"{module}_mutant")
    script = (READ_SCRIPT.format(extra="", params=params, top=module) +
              MITER_SCRIPT.format(module=module, read_mutant=read_mutant))
    if not yosys(work, script):
        return "ERROR netlists do not build, see yosys.log"

    original = [name for name, (direction, _) in
                ports_of(work / "gold_ports.json", module).items() if direction == "output"]
    unreset = {line.split("/", 1)[1] for line in
               (work / "unreset.txt").read_text().split() if "/" in line}
    relax = spec.get("relax", {})
    assume = spec.get("assume", [])
    settle = spec["settle"]

    # Check from reset: outputs match in every cycle, registers from settle on
    ports = ports_of(work / "settle.json", "gold")
    inputs = [name for name, (direction, _) in ports.items() if direction == "input"]
    outputs = [name for name, (direction, _) in ports.items() if direction == "output"]
    state = [name for name in outputs if name not in original]
    try:
        guards = relaxed(state, relax)
    except LookupError as error:
        return f"ERROR {error}"
    limit = max([settle] + [INVARIANTS[name]["cycles"] for _, name in assume])
    body = ["  wire in_clk = clk_i;", "  wire in_rst = rst_ni;", counter(limit),
            instance("gold", "gold", ports, inputs, outputs),
            instance("gate", "gate", ports, inputs, outputs), "  always @* begin",
            "    if (!started) assume (!in_rst);"]
    for port, name in assume:
        try:
            bits = field_bits(work, INVARIANTS[name], ports[port][1])
        except LookupError as error:
            return f"ERROR {error}"
        for bit in bits:
            body.append(f"    if (!in_rst || since_reset < 4'd{INVARIANTS[name]['cycles']}) "
                        f"assume (!{v(port)}[{bit}]);")
    # Registers without a reset start equal, whatever their value, and are
    # held equal in every cycle
    for name in original:
        body.append(f"    assert ({v('gold_' + name)} == {v('gate_' + name)});")
    for name in state:
        condition = "1'b1" if name in unreset else f"in_rst && since_reset >= 4'd{settle}"
        if name in unreset:
            body.append(f"    if (!started) assume ({v('gold_' + name)} == {v('gate_' + name)});")
        if name in guards:
            condition += f" && {v('gold_' + guards[name])}"
        body.append(f"    if ({condition}) assert ({v('gold_' + name)} == {v('gate_' + name)});")
    body.append("  end")
    (work / "settle.sv").write_text(harness(inputs, ports, "\n".join(body)))
    settled = sby(work, "settle", "settle.il", settle + 4, timeout)
    if settled != "PASS":
        return f"{settled} from reset"

    # Step check: from equal registers with reset released, the outputs and
    # the next registers match. Only a relaxed register has a copy of its own.
    ports = ports_of(work / "step.json", "gold")
    inputs = [name for name, (direction, _) in ports.items() if direction == "input"]
    outputs = [name for name, (direction, _) in ports.items() if direction == "output"]
    current = {name[:-2]: name for name in inputs if name.endswith(".q")}
    following = {name[:-2]: name for name in outputs if name.endswith(".d")}
    try:
        guards = relaxed(list(current), relax)
    except LookupError as error:
        return f"ERROR {error}"
    alternate = {current[reg]: "alt_" + current[reg] for reg in guards}
    body = [instance("gold", "gold", ports, inputs, outputs),
            instance("gate", "gate", ports, inputs, outputs, alternate), "  always @* begin",
            "    assume (rst_ni);"]
    for reg, guard in guards.items():
        body.append(f"    if ({v(current[guard])}) "
                    f"assume ({v(alternate[current[reg]])} == {v(current[reg])});")
    for name in original:
        body.append(f"    assert ({v('gold_' + name)} == {v('gate_' + name)});")
    for reg, name in following.items():
        condition = f"{v('gold_' + following[guards[reg]])}" if reg in guards else "1'b1"
        body.append(f"    if ({condition}) assert ({v('gold_' + name)} == {v('gate_' + name)});")
    body.append("  end")
    all_inputs = inputs + list(alternate.values())
    for name in alternate.values():
        ports[name] = ports[name[len("alt_"):]]
    (work / "step.sv").write_text(harness(all_inputs, ports, "\n".join(body)))
    stepped = sby(work, "step", "step.il", 1, timeout)
    if stepped != "PASS":
        return f"{stepped} in the step check"
    return "PASS"


def prove_invariant(name, build, timeout):
    spec = INVARIANTS[name]
    work = build / name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copy(ROOT / "rtl/coc.f", work / "coc.f")
    source = work / "rtl" / spec["file"]
    module = module_of(source)
    script = INVARIANT_SCRIPT.format(module=module, top=module, extra="",
                                     params=params_of(source, module))
    if not yosys(work, script):
        return "ERROR design does not build, see yosys.log"
    ports = ports_of(work / "design.json", "design_under_proof")
    inputs = [name for name, (direction, _) in ports.items() if direction == "input"]
    try:
        bits = field_bits(work, spec, ports[spec["port"]][1])
    except LookupError as error:
        return f"ERROR {error}"
    body = ["  wire in_clk = clk_i;", "  wire in_rst = rst_ni;", counter(spec["cycles"]),
            instance("design_under_proof", "design", ports, inputs, [spec["port"]]),
            "  always @* begin", "    if (!started) assume (!in_rst);"]
    for bit in bits:
        body.append(f"    if (started && in_rst && since_reset < 4'd{spec['cycles']}) "
                    f"assert (!{v('design_' + spec['port'])}[{bit}]);")
    body.append("  end")
    (work / "invariant.sv").write_text(harness(inputs, ports, "\n".join(body)))
    return sby(work, "invariant", "design.il", spec["cycles"] + 3, timeout)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/equiv"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--parallel", type=int, default=2)
    parser.add_argument("names", nargs="*", help="rows and invariants, all of them if none")
    options = parser.parse_args()

    rows = {row["id"]: row for row in read_table(Path(options.table))}
    build = Path(options.build)
    build.mkdir(parents=True, exist_ok=True)
    names = options.names or [*PROOFS, *INVARIANTS]

    def prove(name):
        start = time.time()
        if name in INVARIANTS:
            verdict = prove_invariant(name, build, options.timeout)
            where = INVARIANTS[name]["file"]
        elif name in rows:
            verdict = prove_row(rows[name], build, options.timeout)
            where = rows[name]["file"]
        else:
            verdict, where = "ERROR not in the table", "-"
        return name, where, verdict, time.time() - start

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(options.parallel) as pool:
        for name, where, verdict, seconds in pool.map(prove, names):
            print(f"{name}\t{where}\t{verdict}\t{seconds:.0f} s", flush=True)
            if verdict != "PASS":
                failures += 1
    print(f"{len(names) - failures} proved, {failures} not proved")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
