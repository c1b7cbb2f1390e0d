#!/usr/bin/env python3
# ============================================================================
# report.py : RTL line, branch and cover point figures
# ============================================================================
import argparse
import re
import sys
from collections import defaultdict

# Product RTL only. The macro models under rtl/ram/sim stand in for PDK
# macros and are left out.
RTL_FILE = re.compile(r'(^|/)rtl/(ram/)?[^/]+\.v$')


def fail(message):
    print(f'coverage: FAILED, {message}')
    sys.exit(1)


# ----------------------------------------------------------------------------
# Points of the coverage data file
# ----------------------------------------------------------------------------
# Line and branch points name the lines of their block or arm (S), and
# branch points also their column (n) and arm (o). Instances and builds of
# one module share the same keys, and a key counts as covered when any of
# them ran it.
def line_numbers(fields):
    span = fields.get('S', fields.get('l', ''))
    numbers = []
    for part in span.split(','):
        if not part:
            continue
        first, _, last = part.partition('-')
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def read_points(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    points = {}
    try:
        text = open(path, errors='replace').read().splitlines()
    except OSError as error:
        fail(f'cannot read {path}: {error}')
    for number, row in enumerate(text, 1):
        if not row.startswith('C '):
            continue
        match = re.match(r"C '(.*)' (\d+)$", row)
        if not match:
            fail(f'{path}:{number}: unparsed point')
        count = int(match.group(2))
        fields = {}
        for field in match.group(1).split('\x01'):
            if '\x02' in field:
                name, value = field.split('\x02', 1)
                fields[name] = value
        kind = fields.get('t')
        try:
            if kind in ('line', 'branch'):
                source = fields['f']
                for line in line_numbers(fields):
                    lines[source][line] = max(lines[source].get(line, 0), count)
            if kind == 'branch':
                key = (int(fields['l']), fields['n'], fields['o'])
                branches[source][key] = max(branches[source].get(key, 0), count)
            elif kind == 'covergroup':
                name = fields['h']
                points[name] = points.get(name, 0) + count
        except (KeyError, ValueError):
            fail(f'{path}:{number}: unparsed point')
    return lines, branches, points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--dat', required=True)
    parser.add_argument('--target', type=float)
    parser.add_argument('--detail', required=True)
    args = parser.parse_args()

    lines, branches, points = read_points(args.dat)

    files = sorted(f for f in set(lines) | set(branches) if RTL_FILE.search(f))
    if not files:
        fail('no RTL source in the coverage data')
    if not points:
        fail('no cover points in the coverage data')

    detail = []
    line_hit = line_total = branch_hit = branch_total = 0

    # per file
    detail.append(f'{"File":34} {"Lines":>15} {"Branches":>15}')
    for source in files:
        lh = sum(1 for c in lines[source].values() if c > 0)
        lt = len(lines[source])
        bh = sum(1 for c in branches[source].values() if c > 0)
        bt = len(branches[source])
        line_hit += lh
        line_total += lt
        branch_hit += bh
        branch_total += bt
        name = re.sub(r'^.*?(rtl/)', r'\1', source)
        detail.append(f'{name:34} {lh:6}/{lt:<6} {percent(lh, lt):5.1f}% '
                      f'{bh:6}/{bt:<6} {percent(bh, bt):5.1f}%')

    # uncovered lines and branches
    detail.append('')
    for source in files:
        name = re.sub(r'^.*?(rtl/)', r'\1', source)
        missed = sorted(n for n, c in lines[source].items() if c == 0)
        missed_branches = sorted(k for k, c in branches[source].items() if c == 0)
        if missed:
            detail.append(f'{name} lines not run: {" ".join(map(str, missed))}')
        if missed_branches:
            text = ' '.join(f'{line}:{arm}' for line, _, arm in missed_branches)
            detail.append(f'{name} branches not taken: {text}')

    # cover points
    hit_points = sorted(p for p, c in points.items() if c > 0)
    missed_points = sorted(p for p, c in points.items() if c == 0)
    detail.append('')
    for name in sorted(points):
        detail.append(f'{"hit " if points[name] else "MISS"} {points[name]:10} {name}')
    with open(args.detail, 'w') as handle:
        handle.write('\n'.join(detail) + '\n')

    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    goal = f'  (target {args.target:.0f}%)' if args.target is not None else ''
    print(f'RTL lines     {line_hit:6} of {line_total:6}  {line_pct:5.1f}%{goal}')
    print(f'RTL branches  {branch_hit:6} of {branch_total:6}  {branch_pct:5.1f}%{goal}')
    print(f'cover points  {len(hit_points):6} hit, {len(missed_points)} missed')
    for name in missed_points:
        print(f'  missed {name}')
    print(f'details in {args.detail}')

    # A build reported alone has no target
    if args.target is None:
        return
    if line_pct < args.target or branch_pct < args.target:
        print('coverage: below target')
        sys.exit(1)
    print('coverage: target met')


if __name__ == '__main__':
    main()
