#!/usr/bin/env python3
# Coverage merge and report

import argparse
import collections
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RECORD = re.compile(r"^C '([^']*)' (\d+)$")
KNOWN_TYPES = {"line", "branch", "user", "expr", "toggle", "fsm_state", "fsm_arc"}


def fail_list(title, items):
    print(f"{title}:")
    for item in items:
        print(f"  {item}")


def parse_data(path, errors):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().split("\n")
    if not lines or lines[0] != "# SystemC::Coverage-3":
        errors.append(f"{path}: no SystemC::Coverage-3 header")
        return points
    for number, text in enumerate(lines[1:], start=2):
        if not text:
            continue
        match = RECORD.match(text)
        if not match:
            errors.append(f"{path}:{number}: cannot parse: {text[:80]!r}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, sep, value = item.partition("\x02")
            if not sep:
                errors.append(f"{path}:{number}: field without value: {item[:40]!r}")
                break
            fields[key] = value
        else:
            missing = [key for key in ("f", "l", "t", "page") if key not in fields]
            if missing or fields["t"] not in KNOWN_TYPES:
                errors.append(f"{path}:{number}: bad point {fields}")
                continue
            points.append((fields, int(match.group(2))))
    return points


def expected_files(regression, cases):
    names = []
    with open(regression, encoding="utf-8") as listing:
        for text in listing:
            words = text.split()
            if words and not words[0].startswith("#"):
                tag = re.sub(r"[^A-Za-z0-9]+", "_", " ".join(words[2:])).strip("_")
                names.append(f"tb-{words[0]}-{words[1]}{'-' + tag if tag else ''}.dat")
    for group in cases:
        bench, *specs = group.split()
        for spec in specs:
            name, _, seed = spec.partition(":")
            names.append(f"{bench}-{name}-{seed}.dat")
    return sorted(set(names))


def rtl_path(path):
    parts = path.replace("\\", "/").split("/")
    if "rtl" not in parts:
        return None
    index = len(parts) - 1 - parts[::-1].index("rtl")
    return "/".join(parts[index:])


def has_statements(folder):
    for name in os.listdir(folder):
        if name.endswith(".v"):
            with open(os.path.join(folder, name), encoding="utf-8") as source:
                text = re.sub(r"//.*", "", source.read())
            if re.search(r"\balways\b|\?", text):
                return True
    return False


def load_exclusions(path, errors):
    rules = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            place, _, line = words[0].rpartition(":")
            if len(words) < 3 or not place or not line.isdigit() or words[1] not in ("line", "branch"):
                errors.append(f"{path}:{number}: expected <file>:<line> <line|branch> <reason>")
                continue
            rules.append({"file": place, "line": line, "type": words[1], "reason": words[2], "used": 0})
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--regression", required=True)
    parser.add_argument("--cases", action="append", default=[])
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--cover-dir", default="dv/cover")
    args = parser.parse_args()
    errors = []

    # Check that every run left its file
    expected = expected_files(args.regression, args.cases)
    present = sorted(name for name in os.listdir(args.data) if name.endswith(".dat")) \
        if os.path.isdir(args.data) else []
    missing = [name for name in expected if name not in present]
    print(f"checking {len(expected)} coverage files in {args.data}")
    if missing:
        fail_list(f"{len(missing)} coverage files missing", missing)
        errors.append("missing coverage files")

    # Parse every run's file
    for name in present:
        parse_data(os.path.join(args.data, name), errors)
    if errors:
        fail_list("errors", errors)
        return 1

    # Merge and annotate
    merged = os.path.join(args.out, "merged.dat")
    annotated = os.path.join(args.out, "annotated")
    print(f"merging {len(present)} files into {merged}")
    inputs = [os.path.join(args.data, name) for name in present]
    subprocess.run([args.merge_tool, "--write", merged] + inputs, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run([args.merge_tool, "--annotate", annotated, "--annotate-all", "--annotate-points", merged],
                   check=True, stdout=subprocess.DEVNULL)
    points = parse_data(merged, errors)
    if errors:
        fail_list("errors", errors)
        return 1

    # Sum each RTL point over instances and each cover point over testbenches
    rtl_points = collections.Counter()
    cover_points = collections.Counter()
    for fields, count in points:
        source = rtl_path(fields["f"])
        if source and fields["t"] in ("line", "branch"):
            key = (source, fields["l"], fields.get("n", ""), fields["t"], fields.get("o", ""))
            rtl_points[key] += count
        elif fields["t"] == "user" and f"/{args.cover_dir}/" in "/" + fields["f"]:
            name = fields["h"].rsplit(".", 1)[-1] if "h" in fields else fields.get("o", "")
            key = (os.path.basename(fields["f"]), fields.get("o", name))
            cover_points[key] += count

    # Apply exclusions
    rules = load_exclusions(args.exclude, errors)
    if errors:
        fail_list("errors", errors)
        return 1
    excluded = set()
    for key in rtl_points:
        for rule in rules:
            if key[0] == rule["file"] and key[1] == rule["line"] and key[3] == rule["type"]:
                excluded.add(key)
                rule["used"] += 1
    stale = [f"{rule['file']}:{rule['line']} {rule['type']}" for rule in rules if not rule["used"]]
    if stale:
        fail_list("exclusions that match no point", stale)
        errors.append("stale exclusions")

    # Count per unit
    units = sorted(entry for entry in os.listdir(args.rtl)
                   if os.path.isdir(os.path.join(args.rtl, entry)) and entry != "include"
                   and any(name.endswith(".v") for name in os.listdir(os.path.join(args.rtl, entry))))
    table = collections.defaultdict(lambda: collections.Counter())
    for key, count in rtl_points.items():
        unit = key[0].split("/")[1]
        kind = key[3]
        if key in excluded:
            table[unit][kind + "_excluded"] += 1
            continue
        table[unit][kind + "_total"] += 1
        if count:
            table[unit][kind + "_hit"] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    report = []
    header = f"{'unit':8} {'lines':>16} {'excl':>5} {'branches':>16} {'excl':>5}"
    report.append(header)
    whole = collections.Counter()
    for unit in units + ["rtl"]:
        counts = whole if unit == "rtl" else table.get(unit, collections.Counter())
        if unit != "rtl":
            if not any(counts.values()):
                if has_statements(os.path.join(args.rtl, unit)):
                    errors.append(f"unit {unit} has no coverage data")
                else:
                    report.append(f"{unit:8} no points, wiring only")
                    continue
            whole.update(counts)
        line_text = f"{counts['line_hit']}/{counts['line_total']} " \
            f"{percent(counts['line_hit'], counts['line_total']):5.1f}%"
        branch_text = f"{counts['branch_hit']}/{counts['branch_total']} " \
            f"{percent(counts['branch_hit'], counts['branch_total']):5.1f}%"
        report.append(f"{unit:8} {line_text:>16} {counts['line_excluded']:5} "
                      f"{branch_text:>16} {counts['branch_excluded']:5}")
    line_figure = percent(whole["line_hit"], whole["line_total"])
    branch_figure = percent(whole["branch_hit"], whole["branch_total"])

    # List the RTL points never reached
    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as listing:
        for key in sorted(rtl_points, key=lambda k: (k[0], int(k[1]), k[2], k[3], k[4])):
            if not rtl_points[key] and key not in excluded:
                listing.write(f"{key[0]}:{key[1]} {key[3]} {key[4]}\n")

    # Check the cover points
    unhit = sorted(f"{module}: {name}" for (module, name), count in cover_points.items() if not count)
    report.append("")
    report.append(f"cover points: {len(cover_points) - len(unhit)}/{len(cover_points)} hit")
    if not cover_points:
        errors.append("no cover points in the data")
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as summary:
        summary.write("\n".join(report) + "\n")
        for (module, name), count in sorted(cover_points.items()):
            summary.write(f"{module:20} {name:40} {count}\n")
    print("\n".join(report))
    if unhit:
        fail_list(f"{len(unhit)} cover points not hit", unhit)
        errors.append("cover points not hit")
    if line_figure < LINE_TARGET:
        errors.append(f"line coverage {line_figure:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_figure < BRANCH_TARGET:
        errors.append(f"branch coverage {branch_figure:.1f}% is below {BRANCH_TARGET:.0f}%")
    print(f"points never reached are listed in {args.out}/missed.txt")

    if errors:
        fail_list("coverage FAILED", errors)
        return 1
    print("coverage PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
