#!/usr/bin/env python3
# ============================================================================
# unit_cells.py : cells of each unit in a hierarchical netlist
# ============================================================================
# usage: unit_cells.py NETLIST TOP DEPTH
# Prints every instance down to DEPTH levels below TOP with the library cells
# it holds, its own and those of every module below it. Module variants that
# synthesis writes (name__hash, name$1) are shown under their written name.
import re
import sys
from functools import lru_cache

netlist, top, depth = sys.argv[1], sys.argv[2], int(sys.argv[3])

# ----------------------------------------------------------------------------
# Modules, leaf cells and child instances
# ----------------------------------------------------------------------------
module_re = re.compile(r'^module\s+(\S+?)\s*\(')
inst_re = re.compile(r'^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(')
keywords = {'input', 'output', 'inout', 'wire', 'reg', 'assign', 'supply0', 'supply1'}

leaves = {}
children = {}
current = None
with open(netlist) as chan:
    for line in chan:
        match = module_re.match(line)
        if match:
            current = match.group(1)
            leaves[current] = 0
            children[current] = []
            continue
        if current is None:
            continue
        if line.startswith('endmodule'):
            current = None
            continue
        match = inst_re.match(line)
        if match and match.group(1) not in keywords:
            children[current].append((match.group(1), match.group(2).lstrip('\\')))

if top not in children:
    sys.exit(f'unit_cells: module {top} not found in {netlist}')

for name, insts in children.items():
    leaves[name] = sum(1 for kind, _ in insts if kind not in children)


@lru_cache(maxsize=None)
def total(name):
    return leaves[name] + sum(total(kind) for kind, _ in children[name] if kind in children)


def written(name):
    return re.sub(r'(__[0-9a-f]+)?(\$\d+)?$', '', name)


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def walk(name, path, level):
    for kind, inst in sorted(children[name], key=lambda item: item[1]):
        if kind not in children:
            continue
        print(f'{"  " * level}{path + inst:<58} {written(kind):<22} {total(kind):>9}')
        if level + 1 < depth:
            walk(kind, path + inst + '/', level + 1)


print(f'{"instance":<58} {"module":<22} {"cells":>9}')
print(f'{top:<58} {written(top):<22} {total(top):>9}')
walk(top, '', 0)
