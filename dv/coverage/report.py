#!/usr/bin/env python3
# Coverage report

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

DESIGN_ROOT = "rtl/"
NOT_DESIGN = ("rtl/chk/", "rtl/pkg/")
CODE_TYPES = ("line", "branch")
COVER_TYPES = ("user", "covergroup")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")


def parse_args():
    parser = argparse.ArgumentParser(description="Merge Verilator coverage and report rtl/ per unit")
    parser.add_argument("--out", required=True, help="report folder")
    parser.add_argument("--exclusions", required=True, help="exclusion and gap list")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch percentage")
    parser.add_argument("--expect", nargs="*", default=[], help="data files that must exist")
    parser.add_argument("--ranges", type=int, default=40, help="uncovered ranges to print")
    parser.add_argument("--covers", default=os.path.relpath(Path(__file__).with_name("cover_points.txt")),
                        help="cover points that must be hit")
    parser.add_argument("data", nargs="*", help="coverage data files")
    return parser.parse_args()


def run_tool(arguments):
    result = subprocess.run(["verilator_coverage"] + arguments, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout + result.stderr)
        raise SystemExit(f"coverage: verilator_coverage {arguments[0]} failed")
    return result.stdout


def read_records(path):
    records = []
    for number, line in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        match = RECORD.match(line)
        if not match:
            if line.strip() and not line.startswith("#"):
                raise SystemExit(f"coverage: {path}:{number}: line not understood: {line[:80]!r}")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if "f" not in fields or "t" not in fields:
            raise SystemExit(f"coverage: {path}:{number}: record without file or type: {line[:80]!r}")
        records.append((fields, int(match.group(2))))
    return records


def write_records(path, points):
    lines = ["# SystemC::Coverage-3"]
    for point in points:
        fields = [("f", point["file"]), ("l", str(point["line"])), ("n", point["column"]),
                  ("t", point["type"]), ("o", point["kind"])]
        if point["statements"]:
            fields.append(("S", point["statements"]))
        if point["hier"]:
            fields.append(("h", point["hier"]))
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields)
        lines.append(f"C '{key}' {point['count']}")
    path.write_text("\n".join(lines) + "\n", encoding="latin-1")


def statement_lines(text, line):
    lines = set()
    for part in (text or "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines or {line}


def unit_of(file):
    parts = file.split("/")
    return parts[1] if len(parts) > 2 else "top"


# Merge points of the same source across testbenches, instances and parameter sets
# A cover point is named by its label, so the same label in every instance of a checker and in
# every testbench counts as one point.
def collapse(records):
    points = {}
    for fields, count in records:
        file = fields.get("f", "")
        kind = fields.get("t", "")
        if kind in CODE_TYPES:
            if not file.startswith(DESIGN_ROOT) or file.startswith(NOT_DESIGN):
                continue
            hier = ""
        elif kind in COVER_TYPES:
            if "/verilator/include/" in file:
                continue
            hier = ""
        else:
            continue
        line = int(fields.get("l", "0"))
        key = (file, line, fields.get("n", ""), kind, fields.get("o", ""), hier)
        if kind in COVER_TYPES:
            key = (file, 0, "", kind, fields.get("o", ""), hier)
        point = points.setdefault(key, {
            "file": file, "line": line, "column": key[2], "type": kind, "kind": key[4],
            "hier": hier, "count": 0, "lines": set(), "statements": "", "scopes": set()})
        point["count"] += count
        if kind in COVER_TYPES:
            point["line"] = line
            point["scopes"].add(fields.get("h", ""))
        point["lines"] |= statement_lines(fields.get("S"), line)
    for point in points.values():
        point["statements"] = ",".join(str(number) for number in sorted(point["lines"]))
    return sorted(points.values(), key=lambda p: (p["file"], p["line"], p["column"], p["kind"]))


def read_exclusions(path):
    entries = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) != 5 or parts[0] not in ("exclude", "gap") or not all(parts):
            raise SystemExit(f"coverage: {path}:{number}: expected 'exclude|gap | file | points | text | reason'")
        entries.append({"kind": parts[0], "file": parts[1], "points": parts[2].split(","),
                        "text": parts[3], "reason": parts[4], "where": f"{path}:{number}",
                        "matched": 0, "hit": 0})
    return entries


def read_covers(path):
    names = {}
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        name = text.split()[0]
        if name in names:
            raise SystemExit(f"coverage: {path}:{number}: cover point {name} listed twice")
        names[name] = f"{path}:{number}"
    return names


def match_entry(entries, point):
    for entry in entries:
        if entry["file"] != point["file"]:
            continue
        if entry["points"] != ["*"] and point["kind"] not in entry["points"]:
            continue
        line = source_line(point["file"], point["line"])
        start = (line + " " + source_line(point["file"], point["line"] + 1)).find(entry["text"])
        if 0 <= start < len(line):
            return entry
    return None


def summary(path):
    figures = {}
    for line in run_tool(["--report", "summary", str(path)]).splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Group uncovered points of one file into line ranges
def uncovered_ranges(points, entries):
    ranges = []
    for point in points:
        if point["count"] > 0:
            continue
        entry = match_entry(entries, point)
        reason = entry["reason"] if entry else ""
        first, last = min(point["lines"]), max(point["lines"])
        previous = ranges[-1] if ranges else None
        if (previous and previous["file"] == point["file"] and first <= previous["last"] + 3
                and previous["reason"] == reason):
            previous["last"] = max(previous["last"], last)
            previous["points"] += 1
        else:
            ranges.append({"file": point["file"], "first": first, "last": last, "points": 1,
                           "reason": reason})
    return ranges


def design_files():
    files = sorted(str(path) for path in Path(DESIGN_ROOT).rglob("*.sv"))
    return [file for file in files if not file.startswith(NOT_DESIGN + ("rtl/if/",))]


def source_line(file, number, cache={}):
    if file not in cache:
        try:
            cache[file] = Path(file).read_text(errors="replace").splitlines()
        except OSError:
            cache[file] = []
    lines = cache[file]
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


def main():
    args = parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    failed = []

    # Check that every expected run left its data
    missing = [name for name in args.expect if not Path(name).is_file() or Path(name).stat().st_size == 0]
    for name in missing:
        print(f"coverage: missing data {name}")
    if missing:
        failed.append(f"{len(missing)} runs left no coverage data")
    data = [name for name in args.data if Path(name).is_file()]
    if not data:
        raise SystemExit("coverage: no coverage data")

    # Merge every run
    print(f"coverage: merging {len(data)} data files")
    merged = out / "merged.dat"
    run_tool(["--write", str(merged)] + data)
    points = collapse(read_records(merged))

    # Apply exclusions
    entries = read_exclusions(args.exclusions)
    code, cover = [], []
    for point in points:
        if point["type"] in COVER_TYPES:
            cover.append(point)
            continue
        entry = match_entry(entries, point)
        if entry:
            entry["matched"] += 1
            entry["hit"] += point["count"] > 0
        if entry and entry["kind"] == "exclude":
            continue
        code.append(point)
    for entry in entries:
        if entry["matched"] == 0:
            failed.append(f"{entry['where']} matches no coverage point of {entry['file']}")
        elif entry["kind"] == "exclude" and entry["hit"]:
            failed.append(f"{entry['where']} excludes {entry['hit']} points that were hit")
        elif entry["kind"] == "gap" and entry["hit"] == entry["matched"]:
            print(f"coverage: {entry['where']} is a gap whose {entry['hit']} points were all hit")

    # Write the design points per unit and in total
    units = sorted({unit_of(point["file"]) for point in code})
    shutil.rmtree(out / "units", ignore_errors=True)
    (out / "units").mkdir()
    write_records(out / "rtl.dat", code)
    for unit in units:
        write_records(out / "units" / f"{unit}.dat", [p for p in code if unit_of(p["file"]) == unit])

    # Report line and branch coverage from the tool's own summary
    rows = []
    for unit in units + ["total"]:
        path = out / "rtl.dat" if unit == "total" else out / "units" / f"{unit}.dat"
        figures = summary(path)
        rows.append((unit, figures.get("line", (0, 0)), figures.get("branch", (0, 0))))
    lines = [f"{'unit':<8}{'line':>22}{'branch':>22}"]
    for unit, line, branch in rows:
        marks = "" if min(percent(*line), percent(*branch)) >= args.target else "  below target"
        cells = "".join(f"{f'{hit}/{total}':>14} {percent(hit, total):5.1f}%" for hit, total in (line, branch))
        lines.append(f"{unit:<8}{cells}{marks}")
    excluded = sum(entry["matched"] for entry in entries if entry["kind"] == "exclude")
    gaps = sum(entry["matched"] - entry["hit"] for entry in entries if entry["kind"] == "gap")
    lines.append(f"excluded points: {excluded}, uncovered points with a stated gap: {gaps} "
                 f"(see {args.exclusions})")
    silent = [file for file in design_files() if file not in {point["file"] for point in points}]
    if silent:
        lines.append("design files without coverage points: " + " ".join(silent))

    # Fail a file with procedural code but no point, which no model with coverage has built
    for file in silent:
        text = re.sub(r"//.*", "", Path(file).read_text(errors="replace"))
        if re.search(r"\balways(_ff|_comb|_latch)?\b", text):
            failed.append(f"{file} has always blocks but no coverage point")
    total_line, total_branch = rows[-1][1], rows[-1][2]
    if total_line[1] == 0 or total_branch[1] == 0:
        failed.append("no line or branch points were found in rtl/")
    if percent(*total_line) < args.target:
        failed.append(f"line coverage {percent(*total_line):.1f}% is below {args.target:g}%")
    if percent(*total_branch) < args.target:
        failed.append(f"branch coverage {percent(*total_branch):.1f}% is below {args.target:g}%")

    # Report cover points
    # Every listed point must be found in the data and hit; a point found but not listed fails
    # too, so the list and the checkers stay the same.
    listed = read_covers(args.covers)
    if not listed:
        failed.append(f"{args.covers} lists no cover point")
    found = {}
    for point in cover:
        name = point["kind"]
        if name in found:
            failed.append(f"cover point {name} is defined twice ({found[name]['file']}:{found[name]['line']} "
                          f"and {point['file']}:{point['line']})")
        found[name] = point
    cover_hit = sum(point["count"] > 0 for point in found.values() if point["kind"] in listed)
    lines.append(f"cover points: {cover_hit}/{len(listed)} listed points hit (see {args.covers})")
    cover_lines = [f"{'cover point':<34}{'hits':>12}  source"]
    for name in listed:
        point = found.get(name)
        if point is None:
            cover_lines.append(f"{name:<34}{'missing':>12}")
            failed.append(f"cover point {name} ({listed[name]}) is not in the coverage data")
            continue
        cover_lines.append(f"{name:<34}{point['count']:>12}  {point['file']}:{point['line']}")
        if point["count"] == 0:
            lines.append(f"  not hit: {name} ({point['file']}:{point['line']})")
            failed.append(f"cover point {name} was not hit")
    for name, point in found.items():
        if name not in listed:
            cover_lines.append(f"{name:<34}{point['count']:>12}  {point['file']}:{point['line']}  not listed")
            failed.append(f"cover point {name} ({point['file']}:{point['line']}) is not listed in {args.covers}")
    (out / "covers.txt").write_text("\n".join(cover_lines) + "\n")

    # List the largest uncovered ranges
    ranges = uncovered_ranges(code, entries)
    ranges.sort(key=lambda r: (-r["points"], r["file"], r["first"]))
    listing = ["points  file:lines  first line  [gap reason]"]
    for item in ranges:
        text = source_line(item["file"], item["first"])
        reason = f"  [gap: {item['reason']}]" if item["reason"] else ""
        listing.append(f"{item['points']:>6}  {item['file']}:{item['first']}-{item['last']}  {text}{reason}")
    (out / "uncovered.txt").write_text("\n".join(listing) + "\n")
    shutil.rmtree(out / "annotate", ignore_errors=True)
    annotation = run_tool(["--annotate", str(out / "annotate"), "--annotate-min", "1", str(out / "rtl.dat")])
    for line in annotation.splitlines():
        if "lines with all attached points covered" in line:
            lines.insert(len(rows) + 1, "source " + " ".join(line.split()))
    (out / "summary.txt").write_text("\n".join(lines) + "\n")

    print("\n".join(lines))
    print(f"coverage: largest uncovered ranges ({len(ranges)} in all, see {out / 'uncovered.txt'})")
    print("\n".join(listing[:args.ranges + 1]))
    print(f"coverage: cover point hits")
    print("\n".join(cover_lines))
    print(f"coverage: annotated sources in {out / 'annotate'}")
    for reason in failed:
        print(f"coverage: {reason}")
    print("coverage: failed" if failed else "coverage: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
