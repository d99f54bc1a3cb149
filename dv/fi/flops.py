#!/usr/bin/env python3
import json
import sys


def children(node):
    for value in node.values():
        if isinstance(value, list):
            for child in value:
                if isinstance(child, dict):
                    yield child


def walk(node, kind):
    if node.get("type") == kind:
        yield node
    for child in children(node):
        yield from walk(child, kind)


def clocked(always):
    if always.get("keyword") == "always_ff":
        return True
    return any(item.get("edgeType") in ("POS", "NEG") for item in walk(always, "SENITEM"))


# A flop is a variable written by a nonblocking assignment in a block clocked
# on an edge. Generate blocks become dotted scopes (g_copy[0].copy_q).
def module_flops(module):
    scope_of = {}  # variable address to its generate scope
    cells = []  # (generate scope, cell)

    def declare(node, scope):
        for child in children(node):
            kind = child.get("type")
            if kind == "VAR":
                scope_of[child["addr"]] = scope
            elif kind == "GENBLOCK":
                declare(child, scope + [child["name"]])
            elif kind == "CELL":
                cells.append((scope, child))
            else:
                declare(child, scope)

    declare(module, [])

    flops = set()
    for always in walk(module, "ALWAYS"):
        if not clocked(always):
            continue
        for assign in walk(always, "ASSIGNDLY"):
            for ref in walk(assign, "VARREF"):
                if ref.get("access") == "WR" and ref.get("varp") in scope_of:
                    flops.add(".".join(scope_of[ref["varp"]] + [ref["name"]]))
    return flops, cells


def design_flops(path):
    tree = json.load(open(path))
    modules = {m["addr"]: m for m in tree["modulesp"] if m.get("type") == "MODULE"}
    top = min(modules.values(), key=lambda m: int(m.get("level", 99)))
    found = {addr: module_flops(module) for addr, module in modules.items()}
    result = {}

    def instance(addr, path):
        flops, cells = found[addr]
        for name in flops:
            result[f"{path}.{name}"] = modules[addr]["origName"]
        for scope, cell in cells:
            if cell.get("modp") in modules:
                instance(cell["modp"], ".".join([path] + scope + [cell["name"]]))

    instance(top["addr"], top["name"])
    return result


# One line per flop: hierarchical name, declaring module, and "test" when the
# flop is missing from the second tree, which is elaborated with SYNTHESIS.
def main():
    simulated = design_flops(sys.argv[1])
    synthesized = design_flops(sys.argv[2])
    with open(sys.argv[3], "w") as out:
        for path in sorted(simulated):
            tag = "design" if path in synthesized else "test"
            out.write(f"{path} {simulated[path]} {tag}\n")


if __name__ == "__main__":
    main()
