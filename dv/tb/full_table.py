#!/usr/bin/env python3
# =============================================================================
# full_table.py : result table of the top-full runs
# =============================================================================
import hashlib
import os
import sys

import known_failures

results, source_hash, seed, known_file, log_dir = sys.argv[1:6]
runs = sys.argv[6:]


# Same label and hash as dv/tb/run_top
def label(run):
    parts = run.strip('+').split('+')
    name = next(part[len('test='):] for part in parts if part.startswith('test='))
    scene = [part for part in parts if part.startswith('scene=')]
    if name == 'scene':
        name = os.path.basename(scene[0])[:-len('.txt')]
    return ' '.join([name] + [part for part in parts if not part.startswith(('test=', 'scene='))])


def run_hash(run):
    for part in run.split('+'):
        if part.startswith('scene='):
            path = part[len('scene='):]
            with open(path, 'rb') as file:
                scene = hashlib.sha1(file.read()).hexdigest()
            return hashlib.sha1(f'{source_hash}\n{scene}  {path}\n'.encode()).hexdigest()[:12]
    return source_hash


try:
    known_failures.read_list(known_file)
except known_failures.ListError as error:
    print(f'FAILED: {error}')
    sys.exit(1)

# Last record of each run, on these sources and on any
current = {}
latest = {}
if os.path.exists(results):
    with open(results) as file:
        for line in file:
            fields = line.rstrip('\n').split('\t')
            if len(fields) < 9 or fields[1] != seed:
                continue
            latest[fields[2]] = fields
            current[(fields[0], fields[2])] = fields

# A failure is judged again on its log and exit status against the list as it
# is now. A record without them is a failure.
rows = []
counts = {}
cpu_total = 0
for position, run in enumerate(runs, 1):
    name = label(run)
    record = current.get((run_hash(run), run))
    if record:
        result, cycles, cpu, wall, commit, why = record[3:9]
        if result != 'pass':
            log = os.path.join(log_dir, name.replace(' ', '_').replace('=', '-') + '.log')
            status = record[9] if len(record) > 9 else ''
            if status.isdigit() and os.path.isfile(log):
                result, why = known_failures.verdict_run(known_file, name, log, int(status), '')
            else:
                result = 'fail'
        cpu_total += int(cpu)
    else:
        result, cycles, cpu, wall, commit, why = 'not run', '', '', '', '', ''
        if run in latest:
            older = latest[run]
            why = f'{older[3]} at {older[7]} on other sources ({older[5]} CPU s)'
    counts[result] = counts.get(result, 0) + 1
    rows.append((str(position), name, result, cycles, cpu, wall, commit, why))

header = ('#', 'Run', 'Result', 'Cycles', 'CPU s', 'Wall s', 'Commit', 'Note')
widths = [max(len(row[i]) for row in rows + [header]) for i in range(7)]
for row in [header] + rows:
    print('  '.join(row[i].ljust(widths[i]) for i in range(7)) + '  ' + row[7])
print(f'sources {source_hash}, seed {seed}, {len(runs)} runs in queue order, CPU time of the runs shown {cpu_total} s')
print(', '.join(f'{counts[key]} {key}' for key in ('pass', 'known', 'fail', 'not run') if key in counts))
