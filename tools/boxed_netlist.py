#!/usr/bin/env python3
import re
import sys

MODULE = re.compile(r"^\s*module\s+\\?(\S+?)\s*[(#;]", re.M)
VARIANT = re.compile(r"^(.+)\$\d+$")


def box_of(name, boxes):
    # gatesyn writes unlike places of a kept module as variants (m$1, m$2)
    if name in boxes:
        return name
    variant = VARIANT.match(name)
    if variant and variant.group(1) in boxes:
        return variant.group(1)
    return None


def main():
    source, target, *boxes = sys.argv[1:]
    text = open(source).read()
    kept = []
    found = set()
    variants = set()
    position = 0
    for match in MODULE.finditer(text):
        if match.start() < position:
            continue
        end = text.find("endmodule", match.end())
        if end < 0:
            sys.exit(f"{source}: module {match.group(1)} has no endmodule")
        end += len("endmodule")
        box = box_of(match.group(1), boxes)
        if box:
            found.add(box)
            if box != match.group(1):
                variants.add(match.group(1))
        else:
            kept.append(text[match.start():end])
        position = end

    # every box must stand for a module of the netlist
    missing = sorted(set(boxes) - found)
    if missing:
        sys.exit(f"{source} has no module {', '.join(missing)}")

    # instances of a variant become instances of the box
    if variants:
        names = "|".join(re.escape(name) for name in sorted(variants, key=len, reverse=True))
        instance = re.compile(rf"^(\s*)\\?({names})(\s)", re.M)
        kept = [instance.sub(lambda hit: hit.group(1) + box_of(hit.group(2), boxes) + hit.group(3), module)
                for module in kept]
    open(target, "w").write("\n\n".join(kept) + "\n")


if __name__ == "__main__":
    main()
