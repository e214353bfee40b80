#!/usr/bin/env python3
import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+\\?(\S+?)\s*[(#;]", re.M)
VARIANT = re.compile(r"^(.+)\$\d+$")
DECLARATION = re.compile(r"^\s*(input|output|inout)\b([^;]*);", re.M)
CONNECTION = re.compile(r"\.\\?([^\s(]+)\s*\(([^()]*)\)\s*,?\s*")


def box_of(name, boxes):
    # gatesyn writes unlike places of a kept module as variants (m$1, m$2)
    if name in boxes:
        return name
    variant = VARIANT.match(name)
    if variant and variant.group(1) in boxes:
        return variant.group(1)
    return None


def port_directions(module_text):
    directions = {}
    for match in DECLARATION.finditer(module_text):
        words = re.sub(r"\[[^\]]*\]", " ", match.group(2)).replace(",", " ").split()
        for word in words:
            if word not in ("wire", "reg", "signed"):
                directions[word.lstrip("\\")] = match.group(1)
    return directions


def modules(text, source):
    position = 0
    for match in MODULE.finditer(text):
        if match.start() < position:
            continue
        end = text.find("endmodule", match.end())
        if end < 0:
            sys.exit(f"{source}: module {match.group(1)} has no endmodule")
        end += len("endmodule")
        yield match.group(1), text[match.start():end]
        position = end


def main():
    parser = argparse.ArgumentParser(description="Copy a netlist without the modules that are to be boxed.")
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("boxes", nargs="+")
    parser.add_argument("--ports", help="the boxes as the reference declares them (ref.v.boxes)")
    args = parser.parse_args()

    kept = []
    found = set()
    netlist_ports = {}
    for name, module in modules(open(args.source).read(), args.source):
        box = box_of(name, args.boxes)
        if box:
            found.add(box)
            netlist_ports[name] = port_directions(module)
        else:
            kept.append(module)

    # every box must stand for a module of the netlist
    missing = sorted(set(args.boxes) - found)
    if missing:
        sys.exit(f"{args.source} has no module {', '.join(missing)}")

    text_ports = {}
    if args.ports:
        for name, module in modules(open(args.ports).read(), args.ports):
            text_ports[name] = port_directions(module)

    # instances of a variant become instances of the box. A pin that layout
    # added to a box (a clock tree net, LPN-0191) is left off the instance,
    # because the box's own proof holds the logic on both sides of it. Only
    # inputs may be left off, as an output would leave its net undriven.
    names = "|".join(re.escape(name) for name in sorted(netlist_ports, key=len, reverse=True))
    instance = re.compile(rf"^(\s*)\\?({names})(\s+\\?\S+\s*\()(.*?)(\)\s*;)", re.M | re.S)
    failures = []

    def rewrite(hit):
        module = hit.group(2)
        box = box_of(module, args.boxes)
        body = hit.group(4)
        if box in text_ports:
            def keep_pin(pin):
                name = pin.group(1)
                if name in text_ports[box]:
                    return pin.group(0)
                if netlist_ports[module].get(name) != "input":
                    failures.append(f"{module}: pin {name}, which the text lacks, is no input")
                    return pin.group(0)
                print(f"boxed_netlist.py: {module}{hit.group(3).rstrip('( ')}: "
                      f"pin {name}, which the text lacks, left off", file=sys.stderr)
                return ""
            trimmed = CONNECTION.sub(keep_pin, body)
            if trimmed != body:
                body = trimmed.rstrip().rstrip(",")
        return hit.group(1) + box + hit.group(3) + body + hit.group(5)

    kept = [instance.sub(rewrite, module) for module in kept]
    if failures:
        sys.exit("\n".join(failures))
    open(args.target, "w").write("\n\n".join(kept) + "\n")


if __name__ == "__main__":
    main()
