#!/usr/bin/env python3
"""Prepare synthesized netlists for linking into the whole switch."""
import argparse
import re

IDENT = re.compile(r'(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)')


def rename_modules(text, suffix):
    defined = set(re.findall(r'^module\s+(\\\S+|\w+)', text, re.M))

    def rename(match):
        name = match.group(1)
        if name not in defined:
            return name
        return name + suffix

    return IDENT.sub(rename, text)


def strip_parameters(text):
    # Black-box instances keep their parameter overrides, which the
    # OpenROAD reader does not expect on a gate-level netlist
    out = []
    position = 0
    for match in re.finditer(r'#\(', text):
        if match.start() < position:
            continue
        depth = 0
        index = match.start() + 1
        while True:
            if text[index] == '(':
                depth += 1
            elif text[index] == ')':
                depth -= 1
                if depth == 0:
                    break
            index += 1
        out.append(text[position:match.start()])
        position = index + 1
    out.append(text[position:])
    return ''.join(out)


def retype_instances(text, mapping):
    for instance, cell_type in mapping.items():
        pattern = re.compile(r'^(\s*)(\\\S+|\w+)(\s+\\' + re.escape(instance) + r'\s)', re.M)
        text, count = pattern.subn(lambda m: m.group(1) + cell_type + m.group(3), text)
        if count != 1:
            raise SystemExit(f'instance {instance} found {count} times')
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('source')
    parser.add_argument('target')
    parser.add_argument('--suffix', default='', help='appended to every module name')
    parser.add_argument('--retype', action='append', default=[], metavar='INSTANCE=TYPE',
                        help='give a top-level instance another module')
    args = parser.parse_args()

    with open(args.source) as handle:
        text = handle.read()

    if args.suffix:
        text = rename_modules(text, args.suffix)
    if args.retype:
        text = strip_parameters(text)
        text = retype_instances(text, dict(item.split('=', 1) for item in args.retype))

    with open(args.target, 'w') as handle:
        handle.write(text)


if __name__ == '__main__':
    main()
