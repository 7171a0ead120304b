#!/usr/bin/env python3
"""Write a Yosys netlist with every asap7 standard cell replaced by its Liberty function."""

import argparse
import gzip
import itertools
import re
import sys

# Icarus needs about 10 KB for each instance of a vendor cell model, so the
# reduced top (1.3 million cells) would need about 14 GB to compile. We replace
# each gate by one primitive whose table is its Liberty function over 0, 1 and
# x, and the flops by processes, and keep every net and macro instance.

CELL_START = re.compile(r'^  (\S+) (\\\S+ |\S+) \($')
PIN = re.compile(r'^    \.(\w+)\((.*)\),?$')
ATTRIBUTE = re.compile(r'^\s*\(\*.*\*\)\s*$')
TOKEN = re.compile(r'\s*([A-Za-z_]\w*|[!*+^()&|01])')


def read_functions(paths):
    """Output pin functions of every combinational cell, by cell and pin."""
    functions = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        with opener(path, 'rt') as handle:
            cell = pin = None
            for line in handle:
                match = re.match(r'\s*cell\s*\(\s*"?(\w+)"?\s*\)', line)
                if match:
                    cell, pin = match.group(1), None
                    continue
                match = re.match(r'\s*pin\s*\(\s*"?(\w+)"?\s*\)', line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r'\s*function\s*:\s*"([^"]*)"', line)
                if match and cell and pin:
                    functions.setdefault(cell, {})[pin] = match.group(1)
    return functions


def parse(function):
    """Liberty expression as nested tuples. Inversion binds first, then AND, then OR."""
    tokens = []
    position = 0
    function = function.strip()
    while position < len(function):
        match = TOKEN.match(function, position)
        if not match:
            raise ValueError('cannot read function "%s"' % function)
        tokens.append(match.group(1))
        position = match.end()
    tokens.append(None)
    index = 0

    def peek():
        return tokens[index]

    def take():
        nonlocal index
        index += 1
        return tokens[index - 1]

    def factor():
        token = take()
        if token == '!':
            return ('not', factor())
        if token == '(':
            node = disjunction()
            if take() != ')':
                raise ValueError('unbalanced "%s"' % function)
            return node
        if token in ('0', '1'):
            return ('const', token)
        if token is None or not re.match(r'[A-Za-z_]', token):
            raise ValueError('cannot read function "%s"' % function)
        return ('pin', token)

    def conjunction():
        node = factor()
        while peek() in ('*', '&'):
            take()
            node = ('and', node, factor())
        return node

    def disjunction():
        node = conjunction()
        while peek() in ('+', '|'):
            take()
            node = ('or', node, conjunction())
        return node

    tree = disjunction()
    if peek() is not None:
        raise ValueError('cannot read function "%s"' % function)
    return tree


def pins_of(tree, found):
    if tree[0] == 'pin':
        if tree[1] not in found:
            found.append(tree[1])
    elif tree[0] != 'const':
        for child in tree[1:]:
            pins_of(child, found)
    return found


def evaluate(tree, values):
    """Value of the tree with 0, 1 and x inputs, as Verilog gates give it."""
    kind = tree[0]
    if kind == 'const':
        return tree[1]
    if kind == 'pin':
        return values[tree[1]]
    if kind == 'not':
        value = evaluate(tree[1], values)
        return {'0': '1', '1': '0'}.get(value, 'x')
    left, right = evaluate(tree[1], values), evaluate(tree[2], values)
    if kind == 'and':
        if '0' in (left, right):
            return '0'
        return '1' if left == right == '1' else 'x'
    if '1' in (left, right):
        return '1'
    return '0' if left == right == '0' else 'x'


def primitive(name, tree, inputs):
    """Combinational UDP whose table covers every input of 0, 1 and x."""
    lines = ['primitive %s (y, %s);' % (name, ', '.join(inputs)), '  output y;',
             '  input %s;' % ', '.join(inputs), '  table']
    for values in itertools.product('01x', repeat=len(inputs)):
        result = evaluate(tree, dict(zip(inputs, values)))
        if result != 'x':
            lines.append('    %s : %s;' % (' '.join(values), result))
    lines += ['  endtable', 'endprimitive', '']
    return '\n'.join(lines)


def flop(cell, name, pins, state, groups):
    """Declaration and output of one flop. Its update goes into the process of
    the flops that share its clock, set and reset."""
    if cell == 'DFFHQx4_ASAP7_75t_R':
        key, output, update = (pins['CLK'],), 'Q', pins['D']
    elif cell == 'DFFASRHQNx1_ASAP7_75t_R':
        key, output, update = (pins['CLK'], pins['RESETN'], pins['SETN']), 'QN', '~' + pins['D']
    else:
        raise ValueError('no model for flop %s (%s)' % (cell, name))
    groups.setdefault(key, []).append((state, update))
    lines = ['  reg %s;' % state]
    if output in pins:
        lines.append('  assign %s = %s;' % (pins[output], state))
    return lines


def processes(groups):
    """One process for each clock, set and reset of a module. Icarus takes time
    quadratic in the number of processes on one clock, so they are merged."""
    lines = []
    for key, flops in groups.items():
        if len(key) == 1:
            lines.append('  always @(posedge %s) begin' % key[0])
            lines += ['    %s <= %s;' % flop_pair for flop_pair in flops]
            lines.append('  end')
            continue

        # SETN wins over RESETN, as in the vendor model, and an unknown set or
        # reset makes the state unknown
        clock, resetn, setn = key
        branches = [
            ('if (%s === 1\'b0)' % setn, "1'b0"),
            ('else if (%s === 1\'b0 && %s === 1\'b1)' % (resetn, setn), "1'b1"),
            ('else if (%s !== 1\'b1 || %s !== 1\'b1)' % (resetn, setn), "1'bx"),
            ('else', None),
        ]
        lines.append('  always @(posedge %s or negedge %s or negedge %s)' % key)
        for condition, value in branches:
            lines.append('    %s begin' % condition)
            lines += ['      %s <= %s;' % (state, value or update) for state, update in flops]
            lines.append('    end')
    groups.clear()
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist')
    parser.add_argument('liberty', nargs='+')
    parser.add_argument('-o', '--out', required=True)
    args = parser.parse_args()

    functions = read_functions(args.liberty)
    gates = {}
    groups = {}
    counts = {'gate': 0, 'flop': 0, 'kept': 0}
    with open(args.netlist) as source, open(args.out, 'w') as out:
        lines = iter(source)
        for line in lines:
            match = CELL_START.match(line.rstrip('\n'))
            cell = match.group(1) if match else None
            if not cell or not cell.endswith('_ASAP7_75t_R'):
                if match:
                    counts['kept'] += 1
                if line.startswith('endmodule'):
                    out.write(''.join(text + '\n' for text in processes(groups)))
                # attributes cost Icarus memory and tell the simulation nothing
                if not ATTRIBUTE.match(line):
                    out.write(line)
                continue

            # pins of the instance, one a line
            pins = {}
            for pin_line in lines:
                pin_line = pin_line.rstrip('\n')
                if pin_line == '  );':
                    break
                pin_match = PIN.match(pin_line)
                if not pin_match:
                    sys.exit('unexpected line in %s: %s' % (cell, pin_line))
                # an escaped name ends at a space, so every connection keeps one
                connection = pin_match.group(2).strip()
                if connection:
                    pins[pin_match.group(1)] = connection + ' '

            if cell.startswith('DFF'):
                counts['flop'] += 1
                state = 'inline_q%d' % counts['flop']
                out.write('\n'.join(flop(cell, match.group(2), pins, state, groups)) + '\n')
                continue
            if cell not in functions:
                sys.exit('no Liberty function for %s' % cell)

            # one primitive instance per output, or an assignment for a tie cell
            for pin, function in sorted(functions[cell].items()):
                if pin not in pins:
                    continue
                key = (cell, pin)
                if key not in gates:
                    tree = parse(function)
                    gates[key] = ('%s_%s' % (cell, pin), tree, pins_of(tree, []))
                name, tree, inputs = gates[key]
                if not inputs:
                    out.write("  assign %s = 1'b%s;\n" % (pins[pin], tree[1]))
                    continue
                missing = [input_pin for input_pin in inputs if input_pin not in pins]
                if missing:
                    sys.exit('%s of %s is not connected' % (missing[0], cell))
                out.write('  %s g%d (%s, %s);\n' % (name, counts['gate'], pins[pin],
                                                  ', '.join(pins[input_pin] for input_pin in inputs)))
                counts['gate'] += 1

        out.write('\n')
        for name, tree, inputs in gates.values():
            if inputs:
                out.write(primitive(name, tree, inputs))

    print('%d gates, %d flops, %d other instances kept' %
          (counts['gate'], counts['flop'], counts['kept']))


if __name__ == '__main__':
    main()
