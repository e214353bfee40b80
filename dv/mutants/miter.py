#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
PROOFS = ROOT / "dv/mutants/proofs"


def table_row(mutant):
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        fields = line.split("\t")
        if fields[0] == mutant:
            return dict(zip(header, fields))
    sys.exit(f"no mutant {mutant} in {TABLE}")


def build_list(build):
    defines, sources = [], []
    for word in (ROOT / f"rtl/chv_{build}.f").read_text().split():
        if word.startswith("+define+"):
            defines.append(word[len("+define+"):])
        elif word.startswith("rtl/") and word.endswith(".v"):
            sources.append(ROOT / word)
    return defines, sources


def ports_of(module, defines, sources, work):
    command = ["read_slang", "-I", str(ROOT / "rtl")]
    command += [f"-D {define}" for define in defines]
    command += [str(source) for source in sources] + ["--top", module]
    script = " ".join(command) + f"; hierarchy -top {module}; write_json -compat-int {work}/ports.json"
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"reading {module} failed:\n{result.stderr}")
    design = json.loads((work / "ports.json").read_text())
    ports = design["modules"][module]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def generic_miter(module, ports, when, consumer):
    inputs = [(name, width) for name, direction, width in ports if direction == "input" and name != "clk"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    if "rst_n" not in [name for name, _ in inputs]:
        sys.exit(f"{module} has no rst_n input")

    lines = ["module mutant_miter ("]
    declarations = ["    input logic clk"]
    declarations += [f"    input logic [{width - 1}:0] {name}" for name, width in inputs]
    declarations += [f"    input logic [{dict(inputs)[name] - 1}:0] other_{name}" for name in consumer]
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("")

    # an input that may differ between the sides except where its condition holds
    for name, condition in consumer.items():
        lines.append(f"  always_comb if ({condition}) assume (other_{name} == {name});")
    if consumer:
        lines.append("")

    # the first cycle is a reset, later ones may reset again
    lines.append("  logic reset_done = 1'b0;")
    lines.append("  always_ff @(posedge clk) reset_done <= 1'b1;")
    lines.append("  wire shared_rst_n = reset_done & rst_n;")
    lines.append("")

    for side in ("gold", "mutant"):
        for name, width in outputs:
            lines.append(f"  wire [{width - 1}:0] {side}_{name};")
    lines.append("")

    twin = module if consumer else f"{module}_mutant"
    for side, name in (("gold", module), ("mutant", twin)):
        connections = ["      .clk(clk)"]
        for port, direction, _ in ports:
            if port == "clk":
                continue
            if port == "rst_n":
                connections.append("      .rst_n(shared_rst_n)")
            elif direction == "input" and side == "mutant" and port in consumer:
                connections.append(f"      .{port}(other_{port})")
            elif direction == "input":
                connections.append(f"      .{port}({port})")
            else:
                connections.append(f"      .{port}({side}_{port})")
        lines.append(f"  {name} u_{side} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")

    lines.append("  always_comb begin")
    lines.append("    if (reset_done) begin")
    for name, _ in outputs:
        check = f"assert (gold_{name} == mutant_{name});"
        lines.append(f"      if ({when[name]}) {check}" if name in when else f"      {check}")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("copy", type=Path, help="folder of the rtl copy with the fault")
    parser.add_argument("work", type=Path)
    parser.add_argument("--build", default="small")
    parser.add_argument("--module", help="module to compare, by default the one of the row's file")
    parser.add_argument("--depth", type=int, default=20)
    parser.add_argument("--when", action="append", default=[], metavar="OUTPUT=EXPR",
                        help="compare OUTPUT only where EXPR holds")
    parser.add_argument("--consumer", action="append", default=[], metavar="INPUT=EXPR",
                        help="compare two faultless copies whose INPUT agrees only where EXPR holds")
    args = parser.parse_args()

    row = table_row(args.mutant)
    faulty = Path(row["file"]).name
    module = args.module or Path(faulty).stem
    args.work.mkdir(parents=True, exist_ok=True)
    defines, sources = build_list(args.build)

    # every module of the faulty file gets a mutant twin, instantiations inside it included
    text = (args.copy / faulty).read_text()
    names = re.findall(r"^\s*module\s+(\w+)", text, re.M)
    for name in names:
        text = re.sub(rf"\b{name}\b", f"{name}_mutant", text)
    twin = args.work / f"{Path(faulty).stem}_mutant.v"
    twin.write_text(text)

    # an enclosing module compared instead of the faulty one gets its own twin naming the faulty twins
    extra = []
    if module not in names:
        enclosing = next(source for source in sources
                         if re.search(rf"^\s*module\s+{module}\b", source.read_text(), re.M))
        text = enclosing.read_text()
        for name in names + [module]:
            text = re.sub(rf"\b{name}\b", f"{name}_mutant", text)
        extra.append(args.work / f"{enclosing.stem}_mutant.v")
        extra[-1].write_text(text)

    harness = PROOFS / f"{args.mutant}.sv"
    if harness.exists():
        miter = harness
    else:
        miter = args.work / "mutant_miter.sv"
        when = dict(item.split("=", 1) for item in args.when)
        consumer = dict(item.split("=", 1) for item in args.consumer)
        ports = ports_of(module, defines, sources, args.work)
        miter.write_text(generic_miter(module, ports, when, consumer))

    read = ["read_slang", "-I", str(ROOT / "rtl")] + [f"-D {define}" for define in defines]
    read += [str(source) for source in sources] + [str(twin)] + [str(path) for path in extra]
    read += [str(miter), "--top", "mutant_miter"]

    # registers without a reset start at zero in both copies, one shared power-up state
    sby = f"""[tasks]
pdr
prove
bmc

[options]
pdr: mode prove
prove: mode prove
prove: depth {args.depth}
bmc: mode bmc
bmc: depth {args.depth}
timeout 1200

[engines]
pdr: abc scorr; pdr
prove: smtbmc yices
bmc: smtbmc yices

[script]
{" ".join(read)}
prep -top mutant_miter
memory_map
opt_clean
setundef -zero -init
"""
    (args.work / "mutant.sby").write_text(sby)
    print(args.work / "mutant.sby")


if __name__ == "__main__":
    main()
