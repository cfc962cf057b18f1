#!/usr/bin/env python3
"""Path map and state lists for the netlist equivalence check."""
import re
import sys

NAME = re.compile(r'(?<=\s)\\(\S+)')


def parse_map(text):
    entries = []
    for item in text.split():
        if item.count('=') != 1:
            sys.exit('netlist_map: map entry "%s" is not OLD=NEW' % item)
        old, new = (part.rstrip('.') for part in item.split('='))
        if not old:
            sys.exit('netlist_map: map entry "%s" has no old path' % item)
        entries.append((old, new))

    # Try longer paths first so that a nested move wins over its parent
    entries.sort(key=lambda entry: -len(entry[0]))
    return entries


def map_name(name, entries, counts):
    for old, new in entries:
        if name == old or name.startswith(old + '.'):
            counts[old] += 1
            rest = name[len(old):]
            if not new:
                return rest.lstrip('.')
            return new + rest
    return name


def rename(source, target, entries):
    counts = {old: 0 for old, _ in entries}
    cache = {}

    def replace(match):
        name = match.group(1)
        if name not in cache:
            cache[name] = map_name(name, entries, counts)
        return '\\' + cache[name]

    wires = {}
    with open(source) as handle, open(target, 'w') as out:
        for line in handle:
            stripped = line.lstrip()

            # Drop source attributes, which carry old paths in strings
            if stripped.startswith('attribute '):
                continue
            line = NAME.sub(replace, line)
            if stripped.startswith('wire '):
                name = line.split()[-1]
                wires[name] = wires.get(name, 0) + 1
            out.write(line)

    # Report each entry with the distinct names it moved
    for old, new in entries:
        print('netlist_map: %s -> %s, %d names' % (old, new or '(top)', counts[old]))
    unused = [old for old, _ in entries if counts[old] == 0]
    if unused:
        sys.exit('netlist_map: no name starts with ' + ', '.join(unused))
    clashes = sorted(name for name, count in wires.items() if count > 1)
    if clashes:
        sys.exit('netlist_map: the map gives two wires one name: ' + ' '.join(clashes[:10]))


def cells(source):
    module = None
    cell = None
    for line in open(source):
        words = line.split()
        if not words:
            continue
        if words[0] == 'module':
            module = words[1]
        elif words[0] == 'cell':
            cell = {'type': words[1], 'name': words[2], 'params': {}, 'ports': {}}
        elif cell is not None and words[0] == 'parameter':
            cell['params'][words[1]] = ' '.join(words[2:])
        elif cell is not None and words[0] == 'connect':
            cell['ports'][words[1]] = ' '.join(words[2:])
        elif cell is not None and words[0] == 'end':
            yield module, cell
            cell = None


def state(source, entries):
    counts = {old: 0 for old, _ in entries}
    lines = []
    for _, cell in cells(source):
        if cell['type'] == '$dff':
            register = NAME.sub(lambda match: '\\' + map_name(match.group(1), entries, counts),
                                ' ' + cell['ports']['\\Q']).strip()
            lines.append('register %s width %s clock polarity %s' % (
                register, cell['params']['\\WIDTH'], cell['params']['\\CLK_POLARITY']))
        elif cell['type'] == '$mem_v2':
            memory = map_name(cell['name'].lstrip('\\'), entries, counts)
            params = ' '.join('%s=%s' % item for item in sorted(cell['params'].items())
                              if item[0] != '\\MEMID')
            lines.append('memory %s %s' % (memory, params))
        else:
            sys.exit('netlist_map: unexpected state cell %s %s' % (cell['type'], cell['name']))
    for line in sorted(lines):
        print(line)


def ports(source):
    lines = []
    for line in open(source):
        words = line.split()
        if words[:1] == ['wire'] and ('input' in words or 'output' in words):
            width = words[words.index('width') + 1] if 'width' in words else '1'
            direction = 'input' if 'input' in words else 'output'
            lines.append('%s %s %s' % (direction, width, words[-1]))
    for line in sorted(lines):
        print(line)


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ('rename', 'state', 'ports'):
        sys.exit('usage: netlist_map.py rename IN OUT MAP | state IN MAP | ports IN')
    command = sys.argv[1]
    if command == 'rename':
        rename(sys.argv[2], sys.argv[3], parse_map(sys.argv[4] if len(sys.argv) > 4 else ''))
    elif command == 'state':
        state(sys.argv[2], parse_map(sys.argv[3] if len(sys.argv) > 3 else ''))
    else:
        ports(sys.argv[2])


main()
