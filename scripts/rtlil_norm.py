#!/usr/bin/env python3
"""Print an RTLIL dump as a sorted list of its statements, without source locations.

Each wire, cell, memory, process and connection becomes one line that keeps its module, its
attributes other than src, and its whole body. Two designs whose elaborated netlists differ
only in declaration order or source lines give the same output.
"""
import sys


def statements(lines):
    module = None
    body = []
    attrs = []
    depth = 0
    module_attrs = ()
    for raw in lines:
        line = raw.strip()
        if not line or line.startswith('#') or line.startswith('autoidx'):
            continue
        if line.startswith('attribute \\src '):
            continue
        if line.startswith('module '):
            module = line
            module_attrs = tuple(attrs)
            attrs = []
            continue
        if depth == 0 and line.startswith('attribute '):
            attrs.append(line)
            continue
        if depth == 0 and line == 'end':
            yield (module, ('module attributes',), module_attrs)
            module = None
            attrs = []
            continue
        body.append(line)
        word = line.split()[0]
        if word in ('cell', 'process', 'switch'):
            depth += 1
        elif line == 'end':
            depth -= 1
        if depth == 0:
            yield (module, tuple(attrs), tuple(body))
            body = []
            attrs = []
    if depth != 0 or module is not None:
        sys.exit('rtlil_norm: unbalanced RTLIL in ' + sys.argv[1])


def main():
    if len(sys.argv) != 2:
        sys.exit('usage: rtlil_norm.py FILE.il')
    with open(sys.argv[1]) as handle:
        items = sorted(statements(handle))
    if not items:
        sys.exit('rtlil_norm: no statements in ' + sys.argv[1])
    for module, attrs, body in items:
        print(module, '|', ' '.join(attrs), '|', ' ; '.join(body))


main()
