#!/usr/bin/env python3
import re
import sys

MODULE = re.compile(r"^\s*module\s+\\?(\S+?)\s*[(#;]", re.M)


def main():
    source, target, *boxes = sys.argv[1:]
    text = open(source).read()
    kept = []
    found = set()
    position = 0
    for match in MODULE.finditer(text):
        if match.start() < position:
            continue
        end = text.find("endmodule", match.end())
        if end < 0:
            sys.exit(f"{source}: module {match.group(1)} has no endmodule")
        end += len("endmodule")
        if match.group(1) in boxes:
            found.add(match.group(1))
        else:
            kept.append(text[match.start():end])
        position = end

    # every box must stand for a module of the netlist
    missing = sorted(set(boxes) - found)
    if missing:
        sys.exit(f"{source} has no module {', '.join(missing)}")
    open(target, "w").write("\n\n".join(kept) + "\n")


if __name__ == "__main__":
    main()
