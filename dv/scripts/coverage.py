#!/usr/bin/env python3
# Coverage figures of the RTL
import argparse
import collections
import glob
import os
import re
import sys

TARGET = 90.0
CODE_PAGES = ('v_line', 'v_branch')
COVER_PAGES = ('v_user', 'v_covergroup')


def parse_points(path):
    points = []
    with open(path, encoding='utf-8', errors='replace') as handle:
        header = handle.readline()
        if not header.startswith('# SystemC::Coverage'):
            raise ValueError(f'{path}: not a coverage file')
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip('\n'))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split('\001'):
                if '\002' in item:
                    key, value = item.split('\002', 1)
                    fields[key] = value
            fields['count'] = int(match.group(2))
            points.append(fields)
    return points


def source_lines(spec):
    lines = set()
    for part in filter(None, (spec or '').split(',')):
        if '-' in part:
            first, last = part.split('-', 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    entries = []
    with open(path, encoding='utf-8') as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip('\n')
            if not text.strip() or text.lstrip().startswith('#'):
                continue
            parts = [part.strip() for part in text.split(' | ')]
            if len(parts) != 3 or not all(parts):
                raise ValueError(f'{path}:{number}: expected "file | line text | reason"')
            entries.append({'where': f'{path}:{number}', 'file': parts[0], 'text': parts[1],
                            'reason': parts[2]})
    return entries


def read_named_list(path):
    """Entries of a "name<TAB>reason" list, with # comments."""
    entries = collections.OrderedDict()
    errors = []
    if not os.path.exists(path):
        return entries, errors
    with open(path, encoding='utf-8') as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip('\n')
            if not text.strip() or text.lstrip().startswith('#'):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2 or not parts[1].strip():
                errors.append(f'{path}:{number}: expected "name<TAB>reason"')
                continue
            entries[parts[0]] = {'reason': parts[1].strip(), 'where': f'{path}:{number}'}
    return entries, errors


def cover_module(page):
    # A module specialized by parameters keeps the suffix Verilator gives it (ak_wr_sva__P3_Ca_CB8),
    # so each parameter set has cover points of its own
    return page.split('/', 1)[-1]


def unit_of(path):
    parts = path.split('/')
    return parts[1] if len(parts) > 2 else 'rtl'


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('merged')
    parser.add_argument('exclusions')
    parser.add_argument('--uncovered', type=int, default=20)
    parser.add_argument('--missing', help='list of the tests without a coverage file and why')
    parser.add_argument('--known-misses', help='list of the cover points known to stay unhit and why')
    args = parser.parse_args()
    errors = []
    if args.missing:
        missing, list_errors = read_named_list(args.missing)
        errors += list_errors
        for name, entry in missing.items():
            errors.append(f"test {name} left no coverage file: {entry['reason']}")
    known_misses, list_errors = read_named_list(args.known_misses) if args.known_misses else ({}, [])
    errors += list_errors

    points = parse_points(args.merged)

    # Merge code points over instances and parameter sets
    code = collections.defaultdict(lambda: {'count': 0, 'lines': set()})
    covers = collections.OrderedDict()
    for point in points:
        page = point.get('page', '').split('/')[0]
        if page in CODE_PAGES:
            path = os.path.normpath(os.path.relpath(point.get('f', '')))
            if not path.startswith('rtl/'):
                continue
            key = (path, int(point.get('l', 0)), int(point.get('n', 0)), point.get('o', ''))
            code[key]['count'] += point['count']
            code[key]['lines'] |= source_lines(point.get('S'))
        elif page in COVER_PAGES:
            module = cover_module(point.get('page', ''))
            if page == 'v_user':
                # Name a cover property by its path inside the bound checker, merging the instances
                parts = point.get('h', '').split('.')
                bound = [index for index, part in enumerate(parts) if part.startswith('u_ak_')]
                label = '.'.join(parts[bound[-1] + 1:]) if bound else point.get('o', '')
                if not label:
                    label = f"{os.path.basename(point.get('f', ''))}:{point.get('l')}"
                label = label.replace('__BRA__', '[').replace('__KET__', ']').replace('__DOT__', '.')
                name = f'{module}.{label}'
            else:
                name = point.get('h', '')
            entry = covers.setdefault(name, {'count': 0, 'file': point.get('f'), 'line': point.get('l')})
            entry['count'] += point['count']

    # Apply the exclusions by line text, so that edits above them do not move them
    texts = {}
    excluded_lines = collections.defaultdict(set)
    try:
        entries = read_exclusions(args.exclusions)
    except (OSError, ValueError) as error:
        print(f'[coverage] ERROR {error}')
        return 1
    for entry in entries:
        path = entry['file']
        if not os.path.isfile(path):
            errors.append(f"{entry['where']}: {path} does not exist")
            continue
        if path not in texts:
            with open(path, encoding='utf-8', errors='replace') as handle:
                texts[path] = handle.read().split('\n')
        if entry['text'] == '*':
            matched = set(range(1, len(texts[path]) + 1))
        else:
            matched = {number for number, text in enumerate(texts[path], 1) if entry['text'] in text}
        points_matched = [key for key in code if key[0] == path and key[1] in matched]
        if not points_matched and entry['text'] != '*':
            errors.append(f"{entry['where']}: no coverage point on a line of {path} containing '{entry['text']}'")
            continue
        for key in points_matched:
            excluded_lines[path] |= code[key]['lines'] | {key[1]}
            code[key]['excluded'] = entry
        entry['points'] = len(points_matched)
        entry['hit'] = sum(1 for key in points_matched if code[key]['count'])

    # Count lines: a line is hit when any point that spans it is hit
    line_hits = collections.defaultdict(int)
    for key, point in code.items():
        for number in point['lines']:
            if number in excluded_lines[key[0]]:
                continue
            line_hits[(key[0], number)] = max(line_hits[(key[0], number)], point['count'])

    # Count branches: every arm of an if, case or conditional, the statement blocks left out
    branches = {key: point for key, point in code.items() if key[3] != 'block' and 'excluded' not in point}

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in line_hits.items():
        for table, name in ((units, unit_of(path)), (files, path)):
            table[name][0] += 1
            table[name][1] += 1 if count else 0
    for key, point in branches.items():
        for table, name in ((units, unit_of(key[0])), (files, key[0])):
            table[name][2] += 1
            table[name][3] += 1 if point['count'] else 0

    # Every RTL file must be built by some test or be excluded whole
    for root, _, names in os.walk('rtl'):
        for name in names:
            path = os.path.join(root, name)
            if name.endswith('.v') and path not in files and path not in texts:
                errors.append(f'{path}: no coverage point, so no test builds it or it has no block or branch')

    # Print the figures
    print(f"[coverage] {'unit':<10} {'lines':>6} {'hit':>6} {'line %':>7} {'branches':>9} {'hit':>6} {'branch %':>9}")
    total = [0, 0, 0, 0]
    for name in sorted(units):
        lines, lines_hit, arms, arms_hit = units[name]
        total = [a + b for a, b in zip(total, units[name])]
        line_figure, branch_figure = percent(lines_hit, lines), percent(arms_hit, arms)
        below = '  below target' if min(line_figure, branch_figure) < TARGET else ''
        print(f'[coverage] {name:<10} {lines:>6} {lines_hit:>6} {line_figure:>7.1f} {arms:>9} {arms_hit:>6} '
              f'{branch_figure:>9.1f}{below}')
        if below:
            errors.append(f'unit {name}: line {line_figure:.1f} %, branch {branch_figure:.1f} %, target {TARGET:.0f} %')
    line_total, branch_total = percent(total[1], total[0]), percent(total[3], total[2])
    print(f"[coverage] {'total':<10} {total[0]:>6} {total[1]:>6} {line_total:>7.1f} {total[2]:>9} {total[3]:>6} "
          f'{branch_total:>9.1f}')
    if min(line_total, branch_total) < TARGET:
        errors.append(f'total: line {line_total:.1f} %, branch {branch_total:.1f} %, target {TARGET:.0f} %')

    print('[coverage] files')
    for name in sorted(files):
        lines, lines_hit, arms, arms_hit = files[name]
        print(f'[coverage]   {name:<34} line {percent(lines_hit, lines):5.1f} % ({lines - lines_hit} missed), '
              f'branch {percent(arms_hit, arms):5.1f} % ({arms - arms_hit} missed)')

    # List the largest uncovered runs of lines, by file and line
    missed = sorted(key for key, count in line_hits.items() if not count)
    runs = []
    for path, number in missed:
        if runs and runs[-1][0] == path and number - runs[-1][2] <= 2:
            runs[-1][2] = number
            runs[-1][3] += 1
        else:
            runs.append([path, number, number, 1])
    runs.sort(key=lambda run: -run[3])

    def source(path, number):
        if path not in texts:
            with open(path, encoding='utf-8', errors='replace') as handle:
                texts[path] = handle.read().split('\n')
        return texts[path][number - 1].strip()[:60] if number <= len(texts[path]) else ''

    def print_runs(selected):
        for path, first, last, count in selected:
            print(f'[coverage]   {path}:{first}-{last} ({count} lines) {source(path, first)}')

    print(f'[coverage] largest uncovered parts (of {len(runs)})')
    print_runs(runs[:args.uncovered])
    for name in sorted(units):
        lines, lines_hit, arms, arms_hit = units[name]
        if min(percent(lines_hit, lines), percent(arms_hit, arms)) < TARGET:
            print(f'[coverage] largest uncovered parts of {name}')
            print_runs([run for run in runs if unit_of(run[0]) == name][:8])
            arms_missed = sorted(key for key, point in branches.items() if unit_of(key[0]) == name and not point['count'])
            print(f'[coverage] missed branches of {name} ({len(arms_missed)}, first 12 by file and line)')
            for path, number, column, kind in arms_missed[:12]:
                print(f'[coverage]   {path}:{number} {kind}: {source(path, number)}')

    # List the exclusions and the cover points
    print(f'[coverage] exclusions ({len(entries)})')
    for entry in entries:
        if 'points' in entry:
            print(f"[coverage]   {entry['file']} '{entry['text']}': {entry['points']} points "
                  f"({entry['hit']} hit), {entry['reason']}")
    print(f'[coverage] cover points ({len(covers)})')
    misses = []
    for name, entry in covers.items():
        if entry['count']:
            mark = ''
        elif name in known_misses:
            mark = '  KNOWN MISS'
            misses.append(name)
        else:
            mark = '  NOT HIT'
            errors.append(f'cover point {name} is not hit')
        print(f"[coverage]   {name:<60} {entry['count']:>10}{mark}")
    if not covers:
        errors.append('no cover point in the coverage data')

    # Known misses: an unhit point with its reason; a hit or unknown entry is reported
    if misses:
        print(f'[coverage] known misses ({len(misses)}), listed in {args.known_misses}')
        for name in misses:
            print(f"[coverage]   {name}: {known_misses[name]['reason']}")
    for name, entry in known_misses.items():
        if name not in covers:
            errors.append(f"{entry['where']}: {name} is no cover point of the coverage data")
        elif covers[name]['count']:
            print(f"[coverage] note: {name} is hit {covers[name]['count']} times, so its line of "
                  f"{args.known_misses} can be removed")

    # Every cover module must be bound in some build, or its points would be missing silently
    seen = {cover_module(point.get('page', '')) for point in points if point.get('page', '').startswith('v_user/')}
    for path in sorted(glob.glob('dv/sva/ak_cover_*.sv')):
        with open(path, encoding='utf-8') as handle:
            for module in re.findall(r'^module\s+(\w+)', handle.read(), re.M):
                if module not in seen:
                    errors.append(f'cover module {module} ({path}) has no point in the coverage data')

    for error in errors:
        print(f'[coverage] FAIL {error}')
    hit_covers = sum(1 for entry in covers.values() if entry['count'])
    print(f'coverage: line {line_total:.1f} %, branch {branch_total:.1f} %, '
          f'{hit_covers} of {len(covers)} cover points hit, {len(misses)} known misses, {len(errors)} errors')
    return 1 if errors else 0


if __name__ == '__main__':
    sys.exit(main())
