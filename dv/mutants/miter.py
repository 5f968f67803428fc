#!/usr/bin/env python3
import argparse
import json
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"


def mutant_row(mutant):
    for line in TABLE.read_text().splitlines()[1:]:
        fields = line.split("\t")
        if fields[0] == mutant:
            return fields
    sys.exit(f"no mutant {mutant}")


def read_sources(names):
    sources = []
    for name in names:
        if name.endswith(".f"):
            sources += (ROOT / "rtl" / name).read_text().split()
        else:
            sources.append(name)
    return sources


def identifier(name):
    return name if name.replace("_", "a").isalnum() else f"\\{name} "


def local(copy, name):
    return f"{copy}_" + "".join(c if c.isalnum() else "_" for c in name)


CUT = []


def yosys_read(copy, sources, top, name, exposed, state):
    files = " ".join(str(copy / source) for source in sources)
    steps = [f"read_verilog -lib -sv -I{copy} {copy}/{module}.v" for module in CUT]
    steps += [
        f"read_verilog -sv -I{copy} {files}",
        f"hierarchy -top {top}",
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
    ]

    # a cut module is taken out of both copies: its inputs become outputs that
    # must match, its outputs become inputs that both copies share
    for module in CUT:
        steps += [
            f"expose -cut t:*{module}* %co1 t:*{module}* %d x:* %d",
            f"expose t:*{module}* %ci1 t:*{module}* %d x:* %d",
            f"delete t:*{module}*",
        ]
    if state:
        steps.append("expose -dff w:*")
    if exposed:
        steps.append("expose " + " ".join(f"w:{wire}" for wire in exposed))
    steps += [
        f"rename {top} {name}",
        f"hierarchy -top {name}",
    ]
    return steps


def ports_of(copy, sources, top, work, exposed, state):
    steps = yosys_read(copy, sources, top, top, exposed, state)
    steps = [step for step in steps if not step.startswith("rename")]
    script = "; ".join(steps + [f"write_json {work}/ports.json"])
    subprocess.run(["yosys", "-q", "-p", script], check=True, env=dict(os.environ, TMPDIR="/tmp"))
    module = json.loads((work / "ports.json").read_text())["modules"][top]
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def split_condition(condition):
    negate = condition.startswith("!")
    name = condition.lstrip("!")
    bit = ""
    if name.endswith("]"):
        name, bit = name[:-1].split("[")
        bit = f"[{bit}]"
    return negate, name, bit


def special(condition):
    return condition in ("always", "never") or condition.startswith("after")


def miter_source(ports, outputs_before, held, invariants):
    exposed = {split_condition(wire)[1] for condition, registers in invariants for wire in registers}
    exposed |= {split_condition(condition)[1] for condition, _ in invariants if not special(condition)}
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    lines = ["module wrc_miter ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] {identifier(name)}" for name, width in inputs))
    lines.append(");")
    for name, width in outputs:
        for copy in ("gold", "gate"):
            lines.append(f"  wire [{width - 1}:0] {local(copy, name)};")

    for copy in ("gold", "gate"):
        connections = [f".{identifier(name)}({identifier(name)})" for name, _ in inputs]
        connections += [f".{identifier(name)}({local(copy, name)})" for name, _ in outputs]
        lines.append(f"  wrc_{copy} u_{copy} (" + ", ".join(connections) + ");")

    # reset in the first cycle, outputs compared from the second on
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge clk) started <= 1'b1;")
    lines.append("  always @(*) if (!started) assume (!rst_n);")

    # cycles since the last reset
    lines.append("  reg [3:0] age = 4'd0;")
    lines.append("  always @(posedge clk) if (!rst_n) age <= 4'd0; else if (age != 4'd15) age <= age + 4'd1;")

    for name in held:
        lines.append(f"  always @(*) if (started) assume ({name});")

    # the driver side of a cut net is left without a driver, so it is not compared
    cut = {name[:-2] for name, _ in inputs if name.endswith(".i")}
    for name, _ in outputs:
        if name not in exposed and name in outputs_before and name not in cut:
            lines.append(f"  always @(*) if (started) assert ({local('gold', name)} == {local('gate', name)});")

    # internal invariants, proved along with the outputs so that the induction closes
    for name, _ in outputs:
        if name not in exposed and name not in outputs_before and name not in cut:
            lines.append(f"  always @(*) if (started) assert ({local('gold', name)} == {local('gate', name)});")
    for condition, registers in invariants:
        if condition == "never":
            continue
        guard = "started"
        if condition.startswith("after"):
            guard += f" && age >= 4'd{int(condition[5:])}"
        elif condition != "always":
            negate, name, bit = split_condition(condition)
            lines.append(f"  always @(*) if (started) assert ({local('gold', name)}{bit} == {local('gate', name)}{bit});")
            guard += f" && {'!' if negate else ''}{local('gold', name)}{bit}"
        for register in registers:
            _, name, bit = split_condition(register)
            lines.append(f"  always @(*) if ({guard}) assert ({local('gold', name)}{bit} == {local('gate', name)}{bit});")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--top", required=True)
    parser.add_argument("--sources", required=True, nargs="+", help="files or file lists under rtl/")
    parser.add_argument("--engine", choices=["induction", "bmc"], default="induction")
    parser.add_argument("--hold", nargs="*", default=[], help="inputs assumed high after reset")
    parser.add_argument("--invariant", action="append", default=[],
                        help="COND=REG,REG: registers equal whenever COND is true (always, never, afterN for N cycles after the last reset, or a signal)")
    parser.add_argument("--state", action="store_true",
                        help="every other register is proved equal in both copies at every cycle")
    parser.add_argument("--depth", type=int, default=40)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--cut", nargs="*", default=[], help="identical submodules left out of the proof")
    args = parser.parse_args()
    global CUT
    CUT = args.cut

    _, _, _, path, number, old, new, _ = mutant_row(args.mutant)
    build = pathlib.Path(os.environ.get("BUILD", "build"))
    work = (ROOT / build / "mutants/miter" / args.mutant).resolve()
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for copy in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / copy)

        # the macro models are black boxes for synthesis, the proof needs their contents
        for model in (work / copy / "macros").glob("*.v"):
            model.write_text(model.read_text().replace("(* blackbox *)\n", ""))
    target = work / "gate" / pathlib.Path(path).relative_to("rtl")
    subprocess.run([sys.executable, str(ROOT / "dv/mutants/apply.py"), str(target), number, old, new], check=True)

    sources = read_sources(args.sources)
    invariants = []
    for text in args.invariant:
        condition, registers = text.split("=", 1)
        invariants.append((condition, registers.split(",")))
    exposed = sorted({split_condition(wire)[1] for _, registers in invariants for wire in registers} |
                     {split_condition(condition)[1] for condition, _ in invariants if not special(condition)})
    plain = {name for name, direction, _ in ports_of(work / "gold", sources, args.top, work, [], False)
             if direction == "output"}
    ports = ports_of(work / "gold", sources, args.top, work, exposed, args.state)
    (work / "miter.sv").write_text(miter_source(ports, plain, args.hold, invariants))

    if args.engine == "induction":
        options, engine = f"mode prove\ndepth {args.depth}", "smtbmc yices"
    else:
        options, engine = f"mode bmc\ndepth {args.depth}", "smtbmc yices"

    # registers without reset start from zero in both copies, otherwise the
    # two copies would start from unrelated values
    script = "\n".join(
        yosys_read(work / "gold", sources, args.top, "wrc_gold", exposed, args.state) + ["design -stash wrc_gold"] +
        yosys_read(work / "gate", sources, args.top, "wrc_gate", exposed, args.state) + ["design -stash wrc_gate"] + [
        "design -copy-from wrc_gold -as wrc_gold wrc_gold",
        "design -copy-from wrc_gate -as wrc_gate wrc_gate",
        f"read_verilog -formal {work}/miter.sv",
        "prep -top wrc_miter",
        "flatten",
        "opt -full",
        "techmap t:$shiftx",
        "opt -fast",
        "setundef -zero",
        "setundef -zero -init",
        "opt_clean",
    ])
    (work / "miter.sby").write_text(
        f"[options]\n{options}\ntimeout {args.timeout}\n\n[engines]\n{engine}\n\n[script]\n{script}\n"
    )
    result = subprocess.run(["sby", "-f", "miter.sby"], cwd=work, env=dict(os.environ, TMPDIR="/tmp"),
                            capture_output=True, text=True)
    (work / "sby.log").write_text(result.stdout + result.stderr)
    status = (work / "miter/status").read_text().strip() if (work / "miter/status").exists() else ""
    if result.returncode == 0 and status.startswith("PASS"):
        reach = f"{args.depth}-induction" if args.engine == "induction" else f"bounded, depth {args.depth}"
        print(f"EQUIVALENT {args.mutant} {path}:{number} {args.top} {reach}")
        return 0
    print(f"NOT PROVED {args.mutant} {path}:{number} {args.top} ({status or 'no status'}, see {work}/sby.log)")
    return 1


if __name__ == "__main__":
    sys.exit(main())
