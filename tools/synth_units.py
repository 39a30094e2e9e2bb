#!/usr/bin/env python3
"""Cells, registers and area per unit instance of a synthesized alb_top.

Reads the cell usage by module that synthesis reports and the hierarchical
netlist, and prints one row per alb_ module instance under alb_top with the
totals of its subtree. RAM macros are counted apart from the cells.
"""

import re
import sys

MACRO = re.compile(r"^fake(ram|ram7|regfile)_\d+x\d+$")
REGISTER = re.compile(r"^(DFF|DHL|DLL|ASYNC_DFF)")


def base_name(module):
    # Strip the parameter hash and the variant number
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", module)


def read_usage(path):
    usage = {}
    module = None
    for line in open(path):
        head = re.match(r"^=== (.+) ===", line)
        if head:
            module = head.group(1)
            if module == "design hierarchy":
                module = None
            else:
                usage[module] = {"cells": 0, "area": 0.0, "regs": 0, "macros": {}, "macro_area": 0.0}
            continue
        if module is None:
            continue
        row = re.match(r"^\s+(\d+)\s+([0-9.]+|-)\s+(\S+)\s*$", line)
        if not row or row.group(3) in ("cells", "ports", "bits"):
            continue
        count, area, cell = int(row.group(1)), row.group(2), row.group(3)
        if area == "-":
            continue
        entry = usage[module]
        if MACRO.match(cell):
            entry["macros"][cell] = entry["macros"].get(cell, 0) + count
            entry["macro_area"] += float(area)
            continue
        entry["cells"] += count
        entry["area"] += float(area)
        if REGISTER.match(cell):
            entry["regs"] += count
    return usage


def read_instances(path, modules):
    children = {}
    module = None
    for line in open(path):
        head = re.match(r"^\s*module\s+(\\\S+|\S+?)\s*[(;]", line)
        if head:
            module = head.group(1).lstrip("\\")
            children.setdefault(module, [])
            continue
        inst = re.match(r"^\s*(\\\S+|\S+)\s+(\\\S+|\S+)\s*\(", line)
        if module and inst:
            kind = inst.group(1).lstrip("\\")
            if kind in modules:
                children[module].append((inst.group(2).lstrip("\\"), kind))
    return children


def main():
    usage = read_usage(sys.argv[1])
    children = read_instances(sys.argv[2], usage)
    keys = ("cells", "area", "regs", "macro_area")

    def add(total, other):
        for key in keys:
            total[key] += other[key]
        for cell, count in other["macros"].items():
            total["macros"][cell] = total["macros"].get(cell, 0) + count

    def walk(module, name):
        own = usage.get(module, {"cells": 0, "area": 0.0, "regs": 0, "macros": {}, "macro_area": 0.0})
        node = {"name": name, "module": base_name(module), "count": 1, "children": [],
                "total": {"cells": own["cells"], "area": own["area"], "regs": own["regs"],
                          "macros": dict(own["macros"]), "macro_area": own["macro_area"]}}
        for child, kind in children.get(module, []):
            sub = walk(kind, child)
            node["children"].append(sub)
            add(node["total"], sub["total"])
        return node

    # Fold repeated instances of one unit under one parent, as g_entry[*].u_entry x256
    def fold(nodes):
        folded = []
        by_key = {}
        for node in nodes:
            key = (re.sub(r"\[\d+\]", "[*]", node["name"]), node["module"])
            if key in by_key:
                into = by_key[key]
                into["count"] += node["count"]
                add(into["total"], node["total"])
                into["children"].extend(node["children"])
                continue
            node = dict(node, name=key[0], children=list(node["children"]))
            by_key[key] = node
            folded.append(node)
        for node in folded:
            node["children"] = fold(node["children"])
        return folded

    top_name = sys.argv[3] if len(sys.argv) > 3 else "alb_top"
    root = fold([walk(top_name, top_name)])[0]

    print("%-50s %-16s %9s %9s %11s %6s %10s" %
          ("instance", "module", "cells", "regs", "area um2", "macros", "macro um2"))

    def show(node, depth):
        total = node["total"]
        name = "  " * depth + node["name"] + (" x%d" % node["count"] if node["count"] > 1 else "")
        print("%-50s %-16s %9d %9d %11.1f %6d %10.1f" %
              (name, node["module"], total["cells"], total["regs"], total["area"],
               sum(total["macros"].values()), total["macro_area"]))
        for child in node["children"]:
            show(child, depth + 1)

    show(root, 0)
    top = root["total"]
    print()
    print("macros used:")
    for cell in sorted(top["macros"]):
        print("  %-20s %4d" % (cell, top["macros"][cell]))
    print("cells %d, registers %d, cell area %.1f um2, macros %d, macro area %.1f um2, total area %.1f um2"
          % (top["cells"], top["regs"], top["area"], sum(top["macros"].values()), top["macro_area"],
             top["area"] + top["macro_area"]))


if __name__ == "__main__":
    main()
