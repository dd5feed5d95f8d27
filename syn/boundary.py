#!/usr/bin/env python3
"""Boundary check of the switch top for hierarchical timing."""

# Yosys elaborates the whole switch, keeps each unit of BJ_UNITS
# (syn/config.mk) as a module of its own and flattens everything below it and
# in the top. A unit port is registered when every bit of an output comes
# straight from a flop or a RAM read register, or every bit of an input goes
# only to flop or RAM write inputs (data, enable or reset pins). A signal
# between two units whose sender and receiver ports are both unregistered
# fails, unless the two budgets of syn/constraint.sdc add up to at most one
# cycle. Any cell in the top besides the unit instances fails as well.
# Anything the script can't read or find also fails.

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TOP = 'bj_tsn_switch'
SKIP_PORTS = {'clk_i', 'rst_ni'}

# Cells that hold state. A $mem_v2 counts only when every read port is
# clocked, which memory_dff arranges for the RAM wrappers.
FLOP_TYPES = {
    '$dff', '$dffe', '$adff', '$adffe', '$sdff', '$sdffe', '$sdffce', '$dffsr',
    '$dffsre', '$aldff', '$aldffe', '$memwr', '$memwr_v2', '$meminit',
    '$meminit_v2'
}
# Cells that are not logic on any path
IGNORED_TYPES = {'$check', '$assert', '$assume', '$cover', '$print', '$scopeinfo'}


class CheckError(Exception):
    pass


def file_list(path):
    files = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith('+incdir') or words[0].startswith('//'):
                continue
            if words[0] == '-f':
                files += file_list(os.path.join(ROOT, words[1]))
            else:
                files.append(os.path.join(ROOT, words[0]))
    for name in files:
        if not os.path.isfile(name):
            raise CheckError(f'file list names a missing file: {name}')
    return files


def read_units():
    text = open(os.path.join(ROOT, 'syn', 'config.mk')).read()
    match = re.search(r'^BJ_UNITS\s*=\s*(.+)$', text, re.M)
    if not match:
        raise CheckError('no BJ_UNITS line in syn/config.mk')
    return match.group(1).split()


def read_budgets():
    text = open(os.path.join(ROOT, 'syn', 'constraint.sdc')).read()
    values = dict(re.findall(r'^set\s+(\w+)\s+([0-9.]+)\s*$', text, re.M))
    for name in ('clk_period', 'io_max_fraction'):
        if name not in values:
            raise CheckError(f'constraint.sdc sets no {name}')
    for command in ('set_input_delay', 'set_output_delay'):
        lines = [line for line in text.splitlines() if line.startswith(command + ' -max')]
        if len(lines) != 1 or '$clk_period * $io_max_fraction' not in lines[0]:
            raise CheckError(f'constraint.sdc: expected one {command} -max of '
                             'clk_period * io_max_fraction for every port')
    fraction = float(values['io_max_fraction'])
    # A side may use the cycle less the delay the other side is given
    return 1.0 - fraction, 1.0 - fraction, float(values['clk_period'])


def run_yosys(units, json_path, log_path):
    unit_modules = ' '.join(f'{unit} {unit}$*' for unit in units)
    script = '\n'.join([
        f'read_slang -D SYNTHESIS --keep-hierarchy --top {TOP} -f rtl/{TOP}.f',
        f'hierarchy -check -top {TOP}',
        'proc',
        f'setattr -mod -set keep_hierarchy 1 {unit_modules}',
        'flatten',
        'opt_clean',
        'opt_dff',
        'memory -nomap',
        'opt_clean',
        # Only the cells next to a unit port matter, and the top keeps all
        'select -set near */i:* %co1 */o:* %ci1 %u',
        'select -set inner ' + ' '.join(f'{unit}/c:* {unit}$*/c:*' for unit in units),
        'delete @inner @near %d',
        'opt_clean',
        f'write_json {json_path}',
    ])
    with tempfile.NamedTemporaryFile('w', suffix='.ys', delete=False) as handle:
        handle.write(script + '\n')
        script_path = handle.name
    env = dict(os.environ, TMPDIR='/tmp')
    result = subprocess.run(['yosys', '-q', '-l', log_path, '-s', script_path],
                            cwd=ROOT, env=env, stdout=subprocess.DEVNULL,
                            stderr=subprocess.PIPE, text=True)
    os.unlink(script_path)
    if result.returncode != 0:
        raise CheckError(f'yosys failed (log {log_path}): {result.stderr.strip()[-2000:]}')


def bit_maps(module):
    """Driver and sinks of every bit: ('port', name) or (cell, pin)."""
    drivers = {}
    sinks = defaultdict(list)
    for name, port in module['ports'].items():
        for bit in port['bits']:
            if port['direction'] == 'input':
                drivers[bit] = ('port', name)
            else:
                sinks[bit].append(('port', name))
    for name, cell in module['cells'].items():
        directions = cell.get('port_directions')
        if directions is None:
            raise CheckError(f'cell {name} ({cell["type"]}) has no port directions')
        for pin, bits in cell['connections'].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if directions[pin] == 'output':
                    drivers[bit] = (name, pin)
                else:
                    sinks[bit].append((name, pin))
    return drivers, sinks


def holds_state(cell):
    kind = cell['type']
    if kind in FLOP_TYPES:
        return True
    if kind in ('$memrd', '$memrd_v2'):
        return int(cell['parameters']['CLK_ENABLE'], 2) != 0
    if kind == '$mem_v2':
        ports = int(cell['parameters']['RD_PORTS'], 2)
        return ports == 0 or cell['parameters']['RD_CLK_ENABLE'][-ports:] == '1' * ports
    return False


def classify_unit(name, module):
    """Registered flag of every data port of one unit module."""
    drivers, sinks = bit_maps(module)
    cells = module['cells']
    result = {}
    for port_name, port in module['ports'].items():
        if port_name in SKIP_PORTS:
            continue
        registered = True
        for bit in port['bits']:
            if isinstance(bit, str):
                continue
            if port['direction'] == 'output':
                if bit not in drivers:
                    raise CheckError(f'{name}.{port_name}: a bit has no driver')
                source, _ = drivers[bit]
                if source == 'port' or not holds_state(cells[source]):
                    registered = False
            else:
                for sink, _ in sinks.get(bit, []):
                    if sink == 'port':
                        registered = False
                    elif cells[sink]['type'] in IGNORED_TYPES:
                        continue
                    elif not holds_state(cells[sink]):
                        registered = False
        result[port_name] = registered
    return result


def unit_of(kind, units):
    for unit in units:
        if kind == unit or kind.startswith(unit + '$'):
            return unit
    return None


def check_top(design, units, registered, fits):
    """Unit pairs joined by unregistered ports, and the top's own logic."""
    top = design['modules'].get(TOP)
    if top is None:
        raise CheckError(f'no module {TOP} in the netlist')
    drivers, sinks = bit_maps(top)
    cells = top['cells']
    instances = {name: cell for name, cell in cells.items() if unit_of(cell['type'], units)}
    found = {unit_of(cell['type'], units) for cell in instances.values()}
    missing = [unit for unit in units if unit not in found]
    if missing:
        raise CheckError('units not instantiated in the top: ' + ' '.join(missing))
    logic = sorted(name for name, cell in cells.items()
                   if name not in instances and cell['type'] not in IGNORED_TYPES)

    pairs = defaultdict(set)
    for sender, cell in sorted(instances.items()):
        for pin, bits in cell['connections'].items():
            if cell['port_directions'][pin] != 'output' or pin in SKIP_PORTS:
                continue
            # Follow the bits through the top's own gates to unit inputs
            seen = set()
            todo = [(bit, False) for bit in bits if not isinstance(bit, str)]
            while todo:
                bit, through_logic = todo.pop()
                if bit in seen:
                    continue
                seen.add(bit)
                for sink, sink_pin in sinks.get(bit, []):
                    if sink == 'port':
                        continue
                    if sink in instances:
                        if sink_pin in SKIP_PORTS:
                            continue
                        sent = registered[cell['type']][pin]
                        taken = registered[instances[sink]['type']][sink_pin]
                        if not sent and not taken and not fits:
                            key = (sender, sink)
                            pairs[key].add((pin, sink_pin, through_logic))
                        continue
                    gate = cells[sink]
                    if gate['type'] in IGNORED_TYPES or holds_state(gate):
                        continue
                    for out_pin, out_bits in gate['connections'].items():
                        if gate['port_directions'][out_pin] == 'output':
                            todo += [(b, True) for b in out_bits if not isinstance(b, str)]
    return pairs, logic, instances


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'boundary'))
    parser.add_argument('--json', help='read this netlist instead of running Yosys')
    args = parser.parse_args()

    try:
        units = read_units()
        sender_share, receiver_share, period = read_budgets()
        fits = sender_share + receiver_share <= 1.0
        os.makedirs(args.build, exist_ok=True)
        json_path = args.json or os.path.join(args.build, 'boundary.json')
        if not args.json:
            file_list(os.path.join(ROOT, 'rtl', TOP + '.f'))
            run_yosys(units, json_path, os.path.join(args.build, 'yosys.log'))
        with open(json_path) as handle:
            design = json.load(handle)

        registered = {}
        for name, module in design['modules'].items():
            if unit_of(name, units):
                registered[name] = classify_unit(name, module)
        pairs, logic, instances = check_top(design, units, registered, fits)
    except (CheckError, OSError, KeyError, ValueError) as error:
        print(f'boundary: cannot check: {error}')
        return 2

    print(f'boundary: {len(instances)} unit instances, sender share {sender_share:.2f} '
          f'and receiver share {receiver_share:.2f} of {period:.0f} ps')
    for name in sorted(registered):
        open_ports = sorted(port for port, flag in registered[name].items() if not flag)
        print(f'unit {name}: {len(registered[name]) - len(open_ports)} of '
              f'{len(registered[name])} data ports registered')
        for port in open_ports:
            print(f'  unregistered {port}')

    by_type = defaultdict(lambda: defaultdict(set))
    for (sender, receiver), signals in pairs.items():
        key = (instances[sender]['type'], instances[receiver]['type'])
        for signal in signals:
            by_type[key][signal].add((sender, receiver))
    for (sender, receiver), signals in sorted(by_type.items()):
        print(f'FAIL unregistered both sides: {sender} -> {receiver}')
        for (out_pin, in_pin, through), links in sorted(signals.items()):
            via = ', through top logic' if through else ''
            print(f'  {out_pin} -> {in_pin} ({len(links)} instance pairs{via})')
    if logic:
        print(f'FAIL the top holds {len(logic)} cells besides the unit instances:')
        kinds = defaultdict(int)
        for name in logic:
            kinds[design['modules'][TOP]['cells'][name]['type']] += 1
        for kind, count in sorted(kinds.items()):
            print(f'  {count} x {kind}')
    if by_type or logic:
        return 1
    print('boundary: every signal between units is registered on one side, '
          'and the top holds only wiring')
    return 0


if __name__ == '__main__':
    sys.exit(main())
