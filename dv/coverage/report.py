#!/usr/bin/env python3
"""Summarize Verilator's merged coverage data by RTL unit against the target."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
ROOT = Path(__file__).resolve().parents[2]


def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text or text.startswith('#'):
            continue
        match = pattern.match(text)
        if not match:
            raise SystemExit(f'coverage: unparsed line {number} of {path}')
        fields = {}
        for item in match.group(1).split('\x01')[1:]:
            key, _, value = item.partition('\x02')
            fields[key] = value
        yield fields, int(match.group(2))


def source_lines(fields):
    lines = set()
    for part in fields.get('S', fields['l']).split(','):
        first, _, last = part.partition('-')
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return path.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            return None
    return path.as_posix()


def read_exclusions(path):
    """Each line: FILE or FILE:FIRST[-LAST], a tab or spaces, then the reason."""
    whole = {}
    ranges = defaultdict(list)
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith('#'):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2 or len(parts[1].strip()) < 10:
            raise SystemExit(f'coverage: exclusion on line {number} of {path} has no reason')
        where, reason = parts[0], parts[1].strip()
        name, _, span = where.partition(':')
        if not (ROOT / name).is_file():
            raise SystemExit(f'coverage: exclusion on line {number} names no file: {name}')
        if span:
            first, _, last = span.partition('-')
            ranges[name].append((int(first), int(last or first), reason))
        else:
            whole[name] = reason
    return whole, ranges


def plan_points(path, title):
    """Cover point names from the cover point table under the heading title."""
    names = []
    inside = False
    for text in Path(path).read_text().splitlines():
        if text.strip() == title:
            inside = True
        elif inside and re.match(r'^[A-Z][a-z]', text) and not text.startswith('The '):
            if names:
                break
        match = re.match(r'^``([a-z_0-9.]+)``\s', text)
        if inside and match:
            names.append(match.group(1))
    if not names:
        raise SystemExit(f'coverage: no cover point table "{title}" in {path}')
    return names


def known(path, name):
    return f'- ``{name}``' in Path(path).read_text()


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--data', required=True)
    parser.add_argument('--exclusions', required=True)
    parser.add_argument('--plan', required=True)
    parser.add_argument('--tables', nargs='+', default=['Cover points'],
                        help='headings of the cover point tables in the plan')
    parser.add_argument('--units', nargs='*', default=[],
                        help='RTL folders whose figures are given and judged; all when none is named')
    parser.add_argument('--known', required=True)
    parser.add_argument('--runs', nargs='*', default=[])
    parser.add_argument('--out', required=True)
    parser.add_argument('--files', nargs='*', default=[],
                        help='RTL files whose own figures and unhit lines and branches are listed')
    args = parser.parse_args()

    whole, ranges = read_exclusions(args.exclusions)
    line_count = defaultdict(int)
    branch_count = defaultdict(int)
    user_count = defaultdict(int)
    excluded_lines = defaultdict(set)
    for fields, count in read_points(args.data):
        name = relative(fields.get('f', ''))
        kind = fields.get('t')
        if kind in ('user', 'covergroup'):
            label = fields.get('h', '').split('.')
            key = '.'.join(label[-2:]) if kind == 'covergroup' else label[-1]
            user_count[key] += count
            continue
        if name is None or not name.startswith('rtl/'):
            continue
        if name in whole:
            continue
        lines = source_lines(fields)
        skip = {n for n in lines for first, last, _ in ranges[name] if first <= n <= last}
        excluded_lines[name] |= skip
        if kind == 'branch':
            if int(fields['l']) not in skip:
                branch_count[(name, fields['l'], fields.get('n'), fields.get('o'))] += count
        if kind in ('line', 'branch'):
            for number in lines - skip:
                line_count[(name, number)] = max(line_count[(name, number)], count)

    units = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_count.items():
        unit = name.split('/')[1] if name.count('/') > 1 else 'top'
        units[unit][0] += count > 0
        units[unit][1] += 1
    for (name, *_), count in branch_count.items():
        unit = name.split('/')[1] if name.count('/') > 1 else 'top'
        units[unit][2] += count > 0
        units[unit][3] += 1
    if not units:
        raise SystemExit('coverage: no RTL points in the data')
    for unit in args.units:
        if unit not in units:
            raise SystemExit(f'coverage: no points of unit {unit} in the data')
    if args.units:
        units = {unit: units[unit] for unit in args.units}

    report = []
    failures = []
    report.append(f'{"unit":8} {"lines":>17} {"branches":>17}')
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        line_hit, line_total, branch_hit, branch_total = units[unit]
        totals = [a + b for a, b in zip(totals, units[unit])]
        report.append(f'{unit:8} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}% '
                      f'{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%')
    line_share = percent(totals[0], totals[1])
    branch_share = percent(totals[2], totals[3])
    report.append(f'{"total":8} {totals[0]:6}/{totals[1]:<6} {line_share:5.1f}% '
                  f'{totals[2]:6}/{totals[3]:<6} {branch_share:5.1f}%')
    report.append('')
    for kind, share in (('lines', line_share), ('branches', branch_share)):
        if share >= TARGET:
            report.append(f'target met: {kind} {share:.1f}% of at least {TARGET:.0f}%')
        else:
            note = 'listed in the known issues' if known(args.known, f'coverage {kind}') else 'not listed'
            report.append(f'MISSED target: {kind} {share:.1f}% of at least {TARGET:.0f}% ({note})')
            if note == 'not listed':
                failures.append(f'coverage {kind}')

    for name in args.files:
        report.append('')
        lines = {number: count for (file, number), count in line_count.items() if file == name}
        branches = {key[1:]: count for key, count in branch_count.items() if key[0] == name}
        if not lines:
            report.append(f'{name}: no points in the data')
            failures.append(f'coverage file {name}')
            continue
        line_hit = sum(count > 0 for count in lines.values())
        branch_hit = sum(count > 0 for count in branches.values())
        report.append(f'{name}: lines {line_hit}/{len(lines)} {percent(line_hit, len(lines)):.1f}%, '
                      f'branches {branch_hit}/{len(branches)} {percent(branch_hit, len(branches)):.1f}%')
        unhit = sorted(number for number, count in lines.items() if not count)
        if unhit:
            report.append('  lines not hit: ' + ', '.join(str(number) for number in unhit))
        for (line, name_field, other), count in sorted(branches.items(), key=lambda item: int(item[0][0])):
            if not count:
                report.append(f'  branch not hit: line {line} {other or name_field or ""}'.rstrip())

    report.append('')
    report.append('exclusions:')
    for name, reason in sorted(whole.items()):
        report.append(f'  {name}: whole file, {reason}')
    for name in sorted(ranges):
        for first, last, reason in ranges[name]:
            report.append(f'  {name}:{first}-{last}: {reason}')

    report.append('')
    report.append('cover points of the test plan:')
    for name in [point for title in args.tables for point in plan_points(args.plan, title)]:
        matches = {key: count for key, count in user_count.items()
                   if key == name or key.startswith(name + '.')}
        if not matches:
            report.append(f'  {name}: MISSING from the coverage data')
            failures.append(f'coverage {name}')
            continue
        for key, count in sorted(matches.items()):
            if count:
                report.append(f'  {key}: hit {count}')
            else:
                note = 'listed in the known issues' if known(args.known, f'coverage {key}') else 'not listed'
                report.append(f'  {key}: NOT HIT ({note})')
                if note == 'not listed':
                    failures.append(f'coverage {key}')

    report.append('')
    report.append('runs:')
    for run in args.runs:
        status = Path(run + '.status')
        log = Path(run + '.log')
        lines = log.read_text().splitlines() if log.is_file() else []
        result = next((text for text in reversed(lines) if re.search(r'\d+ passed, \d+ failed', text)), None)
        state = status.read_text().strip() if status.is_file() else 'missing'
        report.append(f'  {Path(run).name}: {result or "no result line"} (exit {state})')
        if state != '0' or result is None:
            failures.append(f'coverage run {Path(run).name}')

    if failures:
        report.append('')
        report.append('coverage FAILED: ' + ', '.join(failures))
    else:
        report.append('')
        report.append('coverage passed')
    text = '\n'.join(report) + '\n'
    Path(args.out).write_text(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
