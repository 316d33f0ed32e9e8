#!/usr/bin/env python3
"""Line, branch and cover-point coverage from the Verilator data of a run.

usage: coverage_summary.py [--min PERCENT] [--tool VERILATOR_COVERAGE]
                           [--since FILE] [--results DIR]
                           [--bins LIST --scope SCOPE]
                           [--plain-dir DIR --plain 'ID...' [--plain-since FILE]]
                           [--set NAME=FILE,...]... [--each NAME]...
                           [--no-points FILE]...
                           OUTDIR DATADIR ID...

Each ID is a test id (NAME.verilator) whose data DATADIR/ID.dat must exist,
and with --since be newer than FILE, which the caller touches before the runs
start, so data left by an earlier run is refused. The data are merged into
OUTDIR/merged.dat, the rtl/ points written to OUTDIR/rtl.dat and annotated
into OUTDIR/annotated, and the figures per file written to
OUTDIR/summary.txt and printed. The last line printed holds the totals. The
exit status is 0 only when every data file was there and fresh, the tools
ran, every line of the merged file was understood, and lines and branches of
rtl/ each reach the minimum.

With --results, the record DIR/ID.result of each run must be there and
fresh as well, and only a run recorded as PASS adds its data and cover
points. The record fails on a run that did not pass, so no point is counted
from a run whose checks failed. A known failure (KNOWN) adds nothing and is
named, without failing the record.

With --bins, the cover points are counted too. LIST names every bin with
its scope (ci: the CI coverage set must hit it, full: the whole list must).
A bin is hit by a covergroup of a unit testbench (from the merged data) or
by a count in DATADIR/ID.bins, which every top-level test of the test list
($TEST_LIST) writes beside its data. A missing or stale record, a line of a
record or of LIST not understood, or a bin of SCOPE or a wider one without
a hit fails the run, and the bin is named.

The top-level tests given with --plain ran without coverage, so they add
their cover-point records (DIR/ID.bins, newer than the --plain-since file)
and no line or branch data. With --results, their test records are read
from the same folder.

Each --set names a group of rtl/ files whose lines and branches are summed
apart and must reach the minimum as well. A file of a set with no point in
the data fails the run, as its coverage was not measured, unless it is
named with --no-points as a file that holds none; such a file with points
fails the run too. A set given with --each also holds every file of it to
the minimum, in lines and in branches where the file has any.
"""

import argparse
import collections
import os
import re
import subprocess
import sys

RTL_PREFIX = "rtl/"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
BIN_LINE = re.compile(r"^([A-Za-z0-9_.\[\]]+)\s+(\d+)$")
LIST_LINE = re.compile(r"^([A-Za-z0-9_.\[\]]+)\s+(ci|full)$")
# a bin of scope ci is needed by both scopes, one of scope full by full only
SCOPES = {"ci": ("ci",), "full": ("ci", "full")}


class CoverageError(Exception):
    pass


def parse_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def span_lines(fields):
    spans = fields.get("S")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def ranges(lines):
    result = []
    for line in sorted(lines):
        if result and line == result[-1][1] + 1:
            result[-1][1] = line
        else:
            result.append([line, line])
    return result


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def run_tool(command):
    try:
        done = subprocess.run(command, capture_output=True, text=True, check=False)
    except OSError as error:
        raise CoverageError(f"cannot run {command[0]}: {error}") from error
    if done.returncode != 0:
        raise CoverageError(
            f"{' '.join(command[:2])} exited {done.returncode}: "
            f"{(done.stderr or done.stdout).strip()[:300]}"
        )


def check_data(data_dir, ids, since):
    problems = []
    files = []
    start = os.path.getmtime(since) if since else None
    for test_id in ids:
        data = os.path.join(data_dir, f"{test_id}.dat")
        if not os.path.isfile(data):
            problems.append(f"{test_id}: no coverage data ({data} missing)")
        elif start is not None and os.path.getmtime(data) < start:
            problems.append(f"{test_id}: coverage data older than the run")
        else:
            files.append(data)
    return files, problems


def passed_runs(results_dir, ids, since):
    # (ids recorded as PASS, problems, ids recorded as KNOWN)
    passed, problems, known = [], [], []
    start = os.path.getmtime(since) if since else None
    for test_id in ids:
        path = os.path.join(results_dir, f"{test_id}.result")
        if not os.path.isfile(path):
            problems.append(f"{test_id}: no test record ({path} missing)")
            continue
        if start is not None and os.path.getmtime(path) < start:
            problems.append(f"{test_id}: test record older than the run")
            continue
        with open(path, encoding="utf-8") as source:
            words = source.read().split()
        verdict = words[0] if words else ""
        if verdict == "PASS":
            passed.append(test_id)
        elif verdict == "KNOWN":
            known.append(test_id)
        else:
            problems.append(f"{test_id}: did not pass, so neither its data nor its cover points count")
    return passed, problems, known


def read_points(merged, rtl_data, groups=None):
    # every record of every instance, summed per source point; covergroup
    # bins of the testbenches go to groups, by name
    counts = collections.defaultdict(int)
    point_fields = {}
    with open(merged, encoding="utf-8") as source, open(rtl_data, "w", encoding="utf-8") as rtl:
        for number, text in enumerate(source, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                rtl.write(text + "\n")
                continue
            if not text.strip():
                continue
            record = RECORD.match(text)
            if not record:
                raise CoverageError(f"{merged}:{number}: line not understood")
            fields = parse_key(record.group(1))
            for name in ("f", "l", "t"):
                if name not in fields:
                    raise CoverageError(f"{merged}:{number}: point without field {name}")
            if fields["t"] == "covergroup" and groups is not None:
                if "h" not in fields:
                    raise CoverageError(f"{merged}:{number}: covergroup bin without a name")
                groups[fields["h"]] += int(record.group(2))
            if not fields["f"].startswith(RTL_PREFIX):
                continue
            rtl.write(text + "\n")
            point = (
                fields["f"],
                int(fields["l"]),
                int(fields.get("n", 0)),
                fields["t"],
                fields.get("o", ""),
            )
            counts[point] += int(record.group(2))
            point_fields[point] = fields
    return counts, point_fields


def summarize(counts, point_fields):
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(dict)
    for point, count in counts.items():
        name, _, _, kind, comment = point
        if kind not in ("line", "branch"):
            continue
        files[name][kind][1] += 1
        if count:
            files[name][kind][0] += 1
        else:
            for covered in span_lines(point_fields[point]):
                missed[name].setdefault(covered, f"{kind} {comment}")

    out = [f"{'file':34} {'lines':>15} {'branches':>15}"]
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name in sorted(files):
        cells = []
        for kind in ("line", "branch"):
            hit, total = files[name][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{percent(hit, total)} {hit:4}/{total:<4}")
        out.append(f"{name:34} {cells[0]:>15} {cells[1]:>15}")
    cells = [
        f"{percent(*totals[kind])} {totals[kind][0]:4}/{totals[kind][1]:<4}"
        for kind in ("line", "branch")
    ]
    out.append(f"{'total':34} {cells[0]:>15} {cells[1]:>15}")

    # an arm without lines of its own (an else or a ternary) is listed at its line
    out.append("")
    out.append("not covered (file:lines, first point):")
    for name in sorted(missed):
        for first, last in ranges(missed[name]):
            where = f"{first}" if first == last else f"{first}-{last}"
            out.append(f"  {name}:{where}  {missed[name][first]}")
    return out, totals


def parse_set(text):
    name, _, files = text.partition("=")
    files = [item.strip() for item in files.split(",") if item.strip()]
    if not name or not files:
        raise argparse.ArgumentTypeError(f"set not understood: {text}")
    return name, files


def summarize_set(name, members, counts, empty, each=False, minimum=0.0):
    # (lines, totals, files whose points disagree with the list of files
    # without any, files below the minimum when each file is held to it)
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for point, count in counts.items():
        kind = point[3]
        if point[0] in members and kind in ("line", "branch"):
            files[point[0]][kind][1] += 1
            files[point[0]][kind][0] += 1 if count else 0
    measured = set(files)
    totals = {"line": [0, 0], "branch": [0, 0]}
    short = []
    out = [f"set {name} ({len(members)} files{', each held to the minimum' if each else ''}):"]
    for member in members:
        cells = []
        for kind, label in (("line", "lines"), ("branch", "branches")):
            hit, total = files[member][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{percent(hit, total)} {hit:4}/{total:<4}")
            if each and total and 100.0 * hit / total < minimum:
                short.append(f"{member} {label}")
        note = ""
        if member in measured and member in empty:
            note = "  has points, though listed as holding none"
        elif member not in measured:
            note = "  holds no point" if member in empty else "  not measured"
        out.append(f"  {member:32} {cells[0]:>15} {cells[1]:>15}{note}")
    cells = [f"{percent(*totals[kind])} {totals[kind][0]:4}/{totals[kind][1]:<4}" for kind in ("line", "branch")]
    out.append(f"  {'total':32} {cells[0]:>15} {cells[1]:>15}")
    unmeasured = [member for member in members if (member in measured) == (member in empty)]
    return out, totals, unmeasured, short


def read_bin_list(path):
    bins = {}
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            line = LIST_LINE.match(text)
            if not line:
                raise CoverageError(f"{path}:{number}: line not understood")
            if line.group(1) in bins:
                raise CoverageError(f"{path}:{number}: bin {line.group(1)} listed twice")
            bins[line.group(1)] = line.group(2)
    if not bins:
        raise CoverageError(f"{path}: no bins listed")
    return bins


def top_level_tests(test_list):
    names = set()
    with open(test_list, encoding="utf-8") as source:
        for text in source:
            words = text.split()
            if len(words) >= 2 and not words[0].startswith("#") and words[1] == "top":
                names.add(words[0])
    return names


def read_bin_records(data_dir, ids, since, test_list):
    # (counts, problems); a top-level run without a fresh record is a problem
    counts = collections.defaultdict(int)
    problems = []
    top = top_level_tests(test_list)
    start = os.path.getmtime(since) if since else None
    for test_id in ids:
        name, _, runner = test_id.rpartition(".")
        if runner != "verilator" or name not in top:
            continue
        path = os.path.join(data_dir, f"{test_id}.bins")
        if not os.path.isfile(path):
            problems.append(f"{test_id}: no cover-point record ({path} missing)")
            continue
        if start is not None and os.path.getmtime(path) < start:
            problems.append(f"{test_id}: cover-point record older than the run")
            continue
        with open(path, encoding="utf-8") as source:
            for number, text in enumerate(source, 1):
                text = text.strip()
                if not text or text.startswith("#"):
                    continue
                line = BIN_LINE.match(text)
                if not line:
                    raise CoverageError(f"{path}:{number}: line not understood")
                counts[line.group(1)] += int(line.group(2))
    return counts, problems


def read_plain_records(plain_dir, ids, since, test_list):
    # cover-point records of top-level runs made without coverage
    top = top_level_tests(test_list)
    problems = [
        f"{test_id}: a run without coverage counts no covergroup, only a top-level test can be given"
        for test_id in ids
        if test_id.rpartition(".")[2] != "verilator" or test_id.rpartition(".")[0] not in top
    ]
    counts, missing = read_bin_records(plain_dir, ids, since, test_list)
    return counts, problems + missing


def natural(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def summarize_bins(listed, counts, scope):
    # (lines, figure, missing bins of the scope)
    out = [f"cover points, scope {scope} (bin, scope, hits):"]
    missing = []
    needed = SCOPES[scope]
    hit = 0
    for name in sorted(listed, key=natural):
        count = counts.get(name, 0)
        out.append(f"  {name:40} {listed[name]:4} {count}")
        if listed[name] in needed:
            if count:
                hit += 1
            else:
                missing.append(name)
    extra = sorted((name for name in counts if name not in listed), key=natural)
    if extra:
        out.append("counted but not in the list (not checked):")
        out.extend(f"  {name:40} {counts[name]}" for name in extra)
    total = sum(1 for name in listed if listed[name] in needed)
    if missing:
        out.append("bins without a hit:")
        out.extend(f"  {name}" for name in missing)
    return out, f"cover points {hit}/{total}", missing


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--min", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--since", help="file touched before the runs started")
    parser.add_argument("--results", help="folder of the test records of the runs with coverage")
    parser.add_argument("--bins", help="list of the cover-point bins and their scopes")
    parser.add_argument("--scope", choices=sorted(SCOPES), default="ci")
    parser.add_argument("--plain-dir", help="folder of the records of the runs without coverage")
    parser.add_argument("--plain", default="", help="top-level test ids run without coverage")
    parser.add_argument("--plain-since", help="file touched before the runs without coverage")
    parser.add_argument("--set", action="append", type=parse_set, default=[], dest="sets",
                        help="NAME=FILE,... of rtl/ files figured apart, each held to the minimum")
    parser.add_argument("--each", action="append", default=[],
                        help="a set whose every file is held to the minimum as well")
    parser.add_argument("--no-points", action="append", default=[], dest="no_points",
                        help="a file of a set that holds no coverage point")
    parser.add_argument("outdir")
    parser.add_argument("data_dir")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    unknown = sorted(set(args.each) - {name for name, _ in args.sets})
    if unknown:
        parser.error(f"--each names no set: {', '.join(unknown)}")

    os.makedirs(args.outdir, exist_ok=True)
    merged = os.path.join(args.outdir, "merged.dat")
    rtl_data = os.path.join(args.outdir, "rtl.dat")
    bins_out = os.path.join(args.outdir, "cover_points.txt")
    for stale in (merged, rtl_data, os.path.join(args.outdir, "summary.txt"), bins_out):
        if os.path.exists(stale):
            os.remove(stale)

    problems = []
    known = []
    groups = collections.defaultdict(int)
    bin_lines, bin_figure, bins_missing = [], None, []
    try:
        if not args.ids:
            raise CoverageError("no Verilator test selected")
        counted = args.ids
        if args.results:
            counted, problems, known = passed_runs(args.results, args.ids, args.since)
        files, data_problems = check_data(args.data_dir, counted, args.since)
        problems.extend(data_problems)
        if not files:
            raise CoverageError("no coverage data to merge")
        run_tool([args.tool, "--write", merged] + files)
        counts, point_fields = read_points(merged, rtl_data, groups)
        out, totals = summarize(counts, point_fields)
        set_figures = []
        for name, members in args.sets:
            set_lines, set_totals, unmeasured, files_short = summarize_set(
                name, members, counts, set(args.no_points), name in args.each, args.min
            )
            out.append("")
            out.extend(set_lines)
            set_figures.append((name, set_totals, unmeasured, files_short))
        if args.bins:
            listed = read_bin_list(args.bins)
            test_list = os.environ.get("TEST_LIST", "dv/tests.list")
            bin_counts, bin_problems = read_bin_records(args.data_dir, counted, args.since, test_list)
            problems.extend(bin_problems)
            plain = args.plain.split()
            if plain:
                if not args.plain_dir:
                    raise CoverageError("--plain needs --plain-dir")
                if args.results:
                    plain, plain_problems, plain_known = passed_runs(args.plain_dir, plain, args.plain_since)
                    problems.extend(plain_problems)
                    known.extend(plain_known)
                plain_counts, plain_problems = read_plain_records(
                    args.plain_dir, plain, args.plain_since, test_list
                )
                problems.extend(plain_problems)
                for name, count in plain_counts.items():
                    bin_counts[name] += count
            for name, count in groups.items():
                bin_counts[name] += count
            bin_lines, bin_figure, bins_missing = summarize_bins(listed, bin_counts, args.scope)
        run_tool(
            [
                args.tool,
                "--annotate",
                os.path.join(args.outdir, "annotated"),
                "--annotate-min",
                "1",
                "--write-info",
                os.path.join(args.outdir, "rtl.info"),
                rtl_data,
            ]
        )
    except (CoverageError, OSError, ValueError) as error:
        for problem in problems:
            print(f"error: {problem}")
        print(f"error: {error}")
        print("coverage not measured")
        return 1

    if bin_lines:
        with open(bins_out, "w", encoding="utf-8") as record:
            record.write("\n".join(bin_lines) + "\n")
        out.append("")
        out.extend(bin_lines)
    out.append("")
    out.append(f"merged {len(files)} of {len(args.ids)} runs")
    if known:
        out.append(f"not counted, as known failures: {', '.join(known)}")
    if args.plain.split():
        out.append(f"cover points also counted from {len(args.plain.split())} runs without coverage")
    out.extend(f"error: {problem}" for problem in problems)
    with open(os.path.join(args.outdir, "summary.txt"), "w", encoding="utf-8") as summary:
        summary.write("\n".join(out) + "\n")
    print("\n".join(out))

    figures = []
    short = []
    for kind, label in (("line", "lines"), ("branch", "branches")):
        hit, total = totals[kind]
        if not total:
            short.append(f"no {label} of {RTL_PREFIX} measured")
            figures.append(f"{label} -")
            continue
        value = 100.0 * hit / total
        figures.append(f"{label} {value:.1f} % ({hit}/{total})")
        if value < args.min:
            short.append(f"{label} below {args.min:g} %")
    for name, set_totals, unmeasured, files_short in set_figures:
        for kind, label in (("line", "lines"), ("branch", "branches")):
            hit, total = set_totals[kind]
            value = 100.0 * hit / total if total else 0.0
            figures.append(f"{name} {label} {value:.1f} % ({hit}/{total})" if total else f"{name} {label} -")
            if not total or value < args.min:
                short.append(f"{name} {label} below {args.min:g} %")
        if files_short:
            short.append(f"{name}: {len(files_short)} figures of its files below {args.min:g} % "
                         f"({', '.join(files_short[:4])}{', ...' if len(files_short) > 4 else ''})")
        if unmeasured:
            short.append(f"{len(unmeasured)} files of {name} not measured, or listed as holding no point and measured "
                         f"({', '.join(unmeasured[:4])}"
                         f"{', ...' if len(unmeasured) > 4 else ''})")
    if bin_figure:
        figures.append(bin_figure)
        if bins_missing:
            short.append(f"{len(bins_missing)} bins without a hit ({', '.join(bins_missing[:6])}"
                         f"{', ...' if len(bins_missing) > 6 else ''})")
    if problems:
        short.append(f"{len(problems)} runs not passed or without fresh data or cover-point record")
    print(", ".join(figures) + (f"; {', '.join(short)}" if short else f", at least {args.min:g} %"))
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
