#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
# the rank compare of chv_osc_merge unrolls past slang's default limit of 4000
SLANG_OPTIONS = ["--unroll-limit=1000000"]
TABLE = ROOT / "dv/mutants/table.tsv"
PROOFS = ROOT / "dv/mutants/proofs"
# A part select indexed by a product (a[i*W +: W]) becomes a shift by a 32-bit amount, which the
# mapping of out-of-range selects turns into hundreds of thousands of multiplexers. peepopt divides
# the product out first, so the multiplexers keep the width of the index.
FOLD = ["opt -fast", "wreduce", "peepopt", "opt_clean"]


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


def read_units(defines, sources, tops, cut, params=(), fold=False, exposed=(), free_units=(), keep=False):
    options = ["-I", str(ROOT / "rtl")] + [f"-D {define}" for define in defines]
    if not cut:
        command = ["read_slang"] + SLANG_OPTIONS + options + [str(source) for source in sources]
        return [" ".join(command + [f"--top {top}" for top in tops])]

    # Yosys' own reader is used here, because read_slang drives the static variable of a
    # function called from two processes from both and resolves the conflict to a constant.
    # The wrappers are emptied only after their parameters are set, so their ports keep their widths.
    read = " ".join(["read_verilog", "-defer"] + options + [str(source) for source in sources])
    script = []
    for index, top in enumerate(tops):
        script += ["design -reset", read]
        if params:
            script.append(" ".join(["chparam"] + [f"-set {name} {value}" for name, value in params] + [top]))
        boxes = " ".join(([] if keep else ["*chv_ram_*"]) + list(free_units))
        script += [f"hierarchy -top {top}", f"rename -top {top}"]
        script += [f"blackbox {boxes}"] if boxes else []
        script += ["proc", "flatten"]
        if fold:
            script += FOLD
        if exposed:
            script += ["memory_map", "opt_clean"] + [f"expose w:{name}" for name in exposed]
        boxes = " ".join(f"t:{box}" for box in boxes.split())
        script += [f"expose -evert -sep __ {boxes}"] if boxes else []
        script += [f"hierarchy -top {top}", f"design -save unit_{index}"]
    script.append("design -reset")
    script += [f"design -copy-from unit_{index} {top}" for index, top in enumerate(tops)]
    return script


def ports_of(module, defines, sources, work, cut, params=(), fold=False, exposed=()):
    script = "; ".join(read_units(defines, sources, [module], cut, params, fold, exposed))
    script += f"; hierarchy -top {module}; write_json -compat-int {work}/ports.json"
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"reading {module} failed:\n{result.stderr}")
    design = json.loads((work / "ports.json").read_text())
    ports = design["modules"][module]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def safe(name):
    return re.sub(r"\W", "_", name)


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"\\{name} "


def generic_miter(module, ports, when, consumer, cut):
    inputs = [(name, width) for name, direction, width in ports
              if direction == "input" and name != "clk" and name not in cut]
    outputs = [(name, width) for name, direction, width in ports if direction == "output" and name not in cut]

    # the read data of a cut memory is shared and its inputs must agree
    cut_reads = [(name, width) for name, direction, width in ports if direction == "input" and name in cut]
    cut_writes = [(name, width) for name, direction, width in ports if direction == "output" and name in cut]
    cut_wire = {name: f"cut_{index}" for index, (name, _) in enumerate(cut_reads + cut_writes)}
    if "rst_n" not in [name for name, _ in inputs]:
        sys.exit(f"{module} has no rst_n input")

    lines = ["module mutant_miter ("]
    declarations = ["    input logic clk"]
    declarations += [f"    input logic [{width - 1}:0] {name}" for name, width in inputs]
    declarations += [f"    input logic [{dict(inputs)[name] - 1}:0] other_{name}" for name in consumer]
    declarations += [f"    input logic [{width - 1}:0] {cut_wire[name]}" for name, width in cut_reads]
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("")

    # an input that may differ between the sides except where its condition holds
    # A multiplexer stands in for an assumption, because the prover folds constraints
    # into the logic before it matches registers, and the matching then fails.
    for name, condition in consumer.items():
        width = dict(inputs)[name]
        lines.append(f"  wire [{width - 1}:0] mutant_in_{name} = ({condition}) ? {name} : other_{name};")
    if consumer:
        lines.append("")

    # the first cycle is a reset, later ones may reset again
    lines.append("  logic reset_done = 1'b0;")
    lines.append("  always_ff @(posedge clk) reset_done <= 1'b1;")
    lines.append("  wire shared_rst_n = reset_done & rst_n;")
    lines.append("")

    for side in ("gold", "mutant"):
        for name, width in outputs + cut_writes:
            lines.append(f"  wire [{width - 1}:0] {side}_{cut_wire.get(name, name)};")
    lines.append("")

    twin = module if consumer else f"{module}_mutant"
    for side, name in (("gold", module), ("mutant", twin)):
        connections = ["      .clk(clk)"]
        for port, direction, _ in ports:
            if port == "clk":
                continue
            if port == "rst_n":
                connections.append("      .rst_n(shared_rst_n)")
            elif port in cut_wire and direction == "input":
                connections.append(f"      .{escaped(port)}({cut_wire[port]})")
            elif port in cut_wire:
                connections.append(f"      .{escaped(port)}({side}_{cut_wire[port]})")
            elif direction == "input" and side == "mutant" and port in consumer:
                connections.append(f"      .{port}(mutant_in_{port})")
            elif direction == "input":
                connections.append(f"      .{port}({port})")
            else:
                connections.append(f"      .{port}({side}_{port})")
        lines.append(f"  {name} u_{side} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")

    lines.append("  always_comb begin")
    for name, _ in cut_writes:
        wire = cut_wire[name]
        lines.append(f"    assert (gold_{wire} == mutant_{wire});")
    lines.append("    if (reset_done) begin")
    for name, _ in outputs:
        check = f"assert (gold_{name} == mutant_{name});"
        lines.append(f"      if ({when[name]}) {check}" if name in when else f"      {check}")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def observe_harness(twin, ports, body):
    inputs = [(name, width) for name, direction, width in ports if direction == "input" and name != "clk"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    if "rst_n" not in [name for name, _ in inputs]:
        sys.exit(f"{twin} has no rst_n input")

    lines = ["module mutant_miter ("]
    declarations = ["    input logic clk"]
    declarations += [f"    input logic [{width - 1}:0] in_{safe(name)}" for name, width in inputs]
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("")
    lines.append("  logic reset_done = 1'b0;")
    lines.append("  always_ff @(posedge clk) reset_done <= 1'b1;")
    lines.append("  wire shared_rst_n = reset_done & in_rst_n;")
    lines.append("")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] mutant_{safe(name)};")
    lines.append("")

    connections = ["      .clk(clk)"]
    for name, direction, _ in ports:
        if name == "clk":
            continue
        if name == "rst_n":
            connections.append("      .rst_n(shared_rst_n)")
        elif direction == "input":
            connections.append(f"      .{escaped(name)}(in_{safe(name)})")
        else:
            connections.append(f"      .{escaped(name)}(mutant_{safe(name)})")
    lines.append(f"  {twin} u_mutant (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append(body.rstrip("\n"))
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("copy", type=Path, help="folder of the rtl copy with the fault")
    parser.add_argument("work", type=Path)
    parser.add_argument("--build", help="build of the file list, by default the small build of the row's block")
    parser.add_argument("--module", help="module to compare, by default the one of the row's file")
    parser.add_argument("--depth", type=int, default=20)
    parser.add_argument("--solver", default="yices", help="SMT solver of the prove and bmc tasks")
    parser.add_argument("--cut-memories", action="store_true",
                        help="replace the RAM wrappers by shared read data and compare their inputs")
    parser.add_argument("--fold-selects", action="store_true",
                        help="fold index products of part selects before mapping, with --cut-memories only")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter of the compared unit, with --cut-memories only")
    parser.add_argument("--when", action="append", default=[], metavar="OUTPUT=EXPR",
                        help="compare OUTPUT only where EXPR holds")
    parser.add_argument("--consumer", action="append", default=[], metavar="INPUT=EXPR",
                        help="compare two faultless copies whose INPUT agrees only where EXPR holds")
    parser.add_argument("--expose", action="append", default=[], metavar="WIRE",
                        help="internal wire of the unit made an output, with --cut-memories only")
    parser.add_argument("--observe", metavar="FILE",
                        help="checker of proofs/ on the faulty copy alone instead of a miter, with --cut-memories only")
    parser.add_argument("--free-unit", action="append", default=[], metavar="MODULE",
                        help="unit removed with its outputs left free, with --observe only")
    parser.add_argument("--keep-memories", action="store_true",
                        help="RAM wrappers kept with any power-up contents, with --observe only")
    parser.add_argument("--through", action="append", default=[], metavar="MODULE",
                        help="module between the compared and the faulty one that gets a twin as well")
    args = parser.parse_args()

    if args.keep_memories and not args.observe:
        sys.exit("--keep-memories needs --observe")
    # kept memories are read by the same reader as cut ones
    yosys_reader = args.cut_memories or args.keep_memories
    params = [tuple(item.split("=", 1)) for item in args.param]
    if params and not yosys_reader:
        sys.exit("--param needs --cut-memories")
    for option, value in (("--fold-selects", args.fold_selects), ("--expose", args.expose),
                          ("--observe", args.observe)):
        if value and not yosys_reader:
            sys.exit(f"{option} needs --cut-memories")
    if args.free_unit and not args.observe:
        sys.exit("--free-unit needs --observe")
    row = table_row(args.mutant)
    faulty = Path(row["file"]).name
    block = next((prefix for prefix in ("osd", "win") if faulty.startswith(f"chv_{prefix}_")), None)
    build = args.build or (f"{block}_small" if block else "small")
    module = args.module or Path(faulty).stem
    args.work.mkdir(parents=True, exist_ok=True)
    defines, sources = build_list(build)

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
        enclosing = [next(source for source in sources
                          if re.search(rf"^\s*module\s+{name}\b", source.read_text(), re.M))
                     for name in args.through + [module]]
        for source in enclosing:
            text = source.read_text()
            for name in names + args.through + [module]:
                text = re.sub(rf"\b{name}\b", f"{name}_mutant", text)
            extra.append(args.work / f"{source.stem}_mutant.v")
            extra[-1].write_text(text)

    harness = PROOFS / f"{args.mutant}.sv"
    if args.observe:
        # the faulty copy alone, read once, with the read data of its memories left free
        unit = args.work / "unit.il"
        script = read_units(defines, sources + [twin] + extra, [f"{module}_mutant"], True, params,
                            args.fold_selects, args.expose, args.free_unit, args.keep_memories)
        script += [f"write_rtlil {unit}", f"write_json -compat-int {args.work}/ports.json"]
        result = subprocess.run(["yosys", "-q", "-p", "; ".join(script)], capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"reading {module}_mutant failed:\n{result.stderr}")
        design = json.loads((args.work / "ports.json").read_text())
        ports = design["modules"][f"{module}_mutant"]["ports"]
        ports = [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]
        miter = args.work / "mutant_miter.sv"
        miter.write_text(observe_harness(f"{module}_mutant", ports, (PROOFS / args.observe).read_text()))
    elif harness.exists():
        miter = harness
    else:
        miter = args.work / "mutant_miter.sv"
        when = dict(item.split("=", 1) for item in args.when)
        consumer = dict(item.split("=", 1) for item in args.consumer)
        ports = ports_of(module, defines, sources, args.work, args.cut_memories, params, args.fold_selects,
                         args.expose)
        cut = set()
        if args.cut_memories:
            plain = ports_of(module, defines, sources, args.work, False)
            cut = {name for name, _, _ in ports} - {name for name, _, _ in plain}
        miter.write_text(generic_miter(module, ports, when, consumer, cut))

    if args.observe:
        # only the logic that the checker reads is kept, and a checker may include files of proofs/
        read = "\n".join([f"read_rtlil {unit}", f"read_verilog -sv -formal -I {PROOFS} {miter}",
                          "hierarchy -top mutant_miter",
                          "proc", "flatten", "opt_clean -purge"])
    elif args.cut_memories:
        if harness.exists():
            sys.exit(f"{harness} and --cut-memories do not go together")
        tops = [module] if args.consumer else [module, f"{module}_mutant"]
        units = sources + [twin] + extra
        read = "\n".join(read_units(defines, units, tops, True, params, args.fold_selects, args.expose) +
                         [f"read_verilog -sv -formal {miter}"])
    else:
        read = ["read_slang"] + SLANG_OPTIONS + ["-I", str(ROOT / "rtl")] + [f"-D {define}" for define in defines]
        read += [str(source) for source in sources] + [str(twin)] + [str(path) for path in extra]
        read = " ".join(read + [str(miter), "--top", "mutant_miter"])

    # registers without a reset start at zero in both copies, one shared power-up state,
    # and at any value in a faulty copy checked alone
    # out-of-range selects of the cut units read a free value of their own in each copy
    initial = "" if args.observe else "setundef -zero -init\n"
    undefined = "techmap t:$shiftx\nsetundef -anyseq\n" if yosys_reader else ""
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
prove: smtbmc {args.solver}
bmc: smtbmc {args.solver}

[script]
{read}
prep -top mutant_miter
memory_map
opt_clean
{initial}{undefined}"""
    (args.work / "mutant.sby").write_text(sby)
    print(args.work / "mutant.sby")


if __name__ == "__main__":
    main()
