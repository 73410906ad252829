#!/usr/bin/env python3
import re
import sys

# read_slang drives a never-assigned variable with a constant x through a $buf,
# which `check` accepts as driven, and it leaves an empty port connection out
# of the cell altogether, so both are looked for here.
ALL_X = re.compile(r"^\d+'x+$")


def parse(path):
    modules = {}
    module = None
    cell = None
    attributes = []
    with open(path) as handle:
        for raw in handle:
            words = raw.split()
            if not words:
                continue
            if words[0] == "attribute":
                attributes.append(words[1])
                continue
            if words[0] == "module":
                module = {"name": words[1], "blackbox": "\\blackbox" in attributes,
                          "inputs": set(), "cells": [], "connects": []}
                modules[words[1]] = module
            elif words[0] == "wire" and module is not None and cell is None:
                if "input" in words or "inout" in words:
                    module["inputs"].add(words[-1])
            elif words[0] == "cell" and module is not None:
                cell = {"type": words[1], "name": words[2], "connects": {}}
                module["cells"].append(cell)
            elif words[0] == "connect" and cell is not None:
                cell["connects"][words[1]] = " ".join(words[2:])
            elif words[0] == "connect" and module is not None:
                module["connects"].append((words[1], " ".join(words[2:])))
            elif words[0] == "end":
                if cell is not None:
                    cell = None
                else:
                    module = None
            attributes = []
    return modules


def main():
    problems = []
    for path in sys.argv[1:]:
        modules = parse(path)
        for module in modules.values():
            if module["blackbox"]:
                continue
            for cell in module["cells"]:
                if cell["type"] == "$buf" and ALL_X.match(cell["connects"].get("\\A", "")):
                    problems.append("%s: %s is never driven" % (module["name"], cell["connects"]["\\Y"]))
                target = modules.get(cell["type"])
                if target is not None:
                    for port in sorted(target["inputs"] - set(cell["connects"])):
                        problems.append("%s: input %s of %s %s is not connected"
                                        % (module["name"], port, cell["type"], cell["name"]))
            for wire, source in module["connects"]:
                if ALL_X.match(source):
                    problems.append("%s: %s is never driven" % (module["name"], wire))
    for problem in problems:
        print(problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
