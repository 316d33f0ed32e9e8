#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged Verilator coverage file.

usage: coverage_summary.py MERGED.dat OUTDIR [TESTS.log]

Writes OUTDIR/rtl.dat (the rtl/ points only, for annotation) and
OUTDIR/summary.txt, and prints the summary.
"""

import collections
import re
import sys

RTL_PREFIX = "rtl/"
RECORD = re.compile(r"^C '(.*)' (\d+)$")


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


def main():
    merged, outdir = sys.argv[1], sys.argv[2]
    tests_log = sys.argv[3] if len(sys.argv) > 3 else None

    # points of every instance, merged per source point
    counts = collections.defaultdict(int)
    point_fields = {}
    with open(merged, encoding="utf-8") as source, open(
        f"{outdir}/rtl.dat", "w", encoding="utf-8"
    ) as rtl:
        for text in source:
            record = RECORD.match(text.rstrip("\n"))
            if not record:
                if text.startswith("#"):
                    rtl.write(text)
                continue
            fields = parse_key(record.group(1))
            if not fields.get("f", "").startswith(RTL_PREFIX):
                continue
            rtl.write(text)
            point = (
                fields["f"],
                int(fields["l"]),
                int(fields.get("n", 0)),
                fields["t"],
                fields["o"],
            )
            counts[point] += int(record.group(2))
            point_fields[point] = fields

    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(dict)
    for point, count in counts.items():
        name, line, _, kind, comment = point
        if kind not in ("line", "branch"):
            continue
        files[name][kind][1] += 1
        if count:
            files[name][kind][0] += 1
        else:
            for covered in span_lines(point_fields[point]):
                missed[name].setdefault(covered, f"{kind} {comment}")

    out = []
    if tests_log:
        with open(tests_log, encoding="utf-8") as log:
            records = [text.rstrip() for text in log if re.match(r"^(PASS|FAIL) ", text)]
        tests = [text for text in records if text.startswith("FAIL")]
        out.append(f"tests: {len(records) - len(tests)} passed, {len(tests)} failed")
        out.extend(f"  {text}" for text in tests)
        out.append("")

    out.append(f"{'file':34} {'lines':>15} {'branches':>15}")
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

    text = "\n".join(out) + "\n"
    with open(f"{outdir}/summary.txt", "w", encoding="utf-8") as summary:
        summary.write(text)
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
