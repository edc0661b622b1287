#!/usr/bin/env python3
# =============================================================================
# report.py : merge coverage files and report against the limit
# =============================================================================
import argparse
import fnmatch
import pathlib
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def parse_point(body):
    fields = {}
    for item in body.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def read_runs(runs, tests):
    points = {}
    missing = []
    for test in tests:
        path = runs / test / "coverage.dat"
        if not path.is_file() or path.stat().st_size == 0:
            missing.append(test)
            continue
        for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if line.startswith("#") or not line.strip():
                continue
            match = POINT.match(line)
            if not match:
                sys.exit(f"coverage: {path}:{number}: unparsed line")
            fields = parse_point(match.group(1))
            key = (fields.get("page", ""), fields.get("f", ""), fields.get("l", ""),
                   fields.get("n", ""), fields.get("o", ""), fields.get("h", ""))
            points[key] = points.get(key, 0) + int(match.group(2))
    return points, missing


def read_exclusions(path):
    rules = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) < 3 or not parts[2].strip():
            sys.exit(f"coverage: {path}:{number}: an exclusion needs a file, lines and a reason")
        first, _, last = parts[1].partition("-")
        rules.append((parts[0], int(first), int(last or first), parts[2]))
    return rules


def excluded(rules, file, line):
    for pattern, first, last, _ in rules:
        if fnmatch.fnmatch(file, pattern) and first <= line <= last:
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--xfail", default="")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--known", default="")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    runs = pathlib.Path(args.runs)
    tests = args.tests.split()
    xfail = set(args.xfail.split())
    if not tests:
        sys.exit("coverage: no tests")

    failed = []
    for test in tests:
        result = runs / test / "result"
        state = result.read_text().strip() if result.is_file() else "MISSING"
        if state != "PASS" and test not in xfail:
            failed.append(f"{test} ({state})")

    points, missing = read_runs(runs, tests)
    rules = read_exclusions(args.exclude)

    # RTL only, without the bound checkers; per-instance points are merged
    # per source line so that each line and branch counts once.
    merged = {}
    for (page, file, line, column, comment, _), count in points.items():
        kind = page.split("/")[0]
        if kind not in ("v_line", "v_branch", "v_user"):
            continue
        path = file.split("/rtl/", 1)
        if kind != "v_user":
            if len(path) != 2 or file.endswith("_chk.sv"):
                continue
            file = "rtl/" + path[1]
            if excluded(rules, file, int(line)):
                continue
        key = (kind, file, int(line), column, comment)
        merged[key] = merged.get(key, 0) + count

    lines = []
    totals = {}
    units = {}
    for (kind, file, line, _, comment), count in sorted(merged.items()):
        if kind == "v_user":
            continue
        metric = "line" if kind == "v_line" else "branch"
        hit, total = totals.get(metric, (0, 0))
        totals[metric] = (hit + (count > 0), total + 1)
        unit = file.split("/")[1] if file.count("/") > 1 else "top"
        uhit, utotal = units.get((unit, metric), (0, 0))
        units[(unit, metric)] = (uhit + (count > 0), utotal + 1)

    lines.append(f"coverage of {len(tests)} top-level runs, limit {args.limit:.0f}%")
    short = []
    for metric in ("line", "branch"):
        hit, total = totals.get(metric, (0, 0))
        if total == 0:
            sys.exit(f"coverage: no {metric} points found")
        percent = 100.0 * hit / total
        lines.append(f"{metric:7s} {hit:6d} of {total:6d}  {percent:5.1f}%")
        if percent < args.limit:
            short.append(f"{metric} {percent:.1f}%")

    lines.append("per unit (line, branch):")
    for unit in sorted({u for u, _ in units}):
        row = []
        for metric in ("line", "branch"):
            hit, total = units.get((unit, metric), (0, 0))
            row.append(f"{100.0 * hit / total:5.1f}% of {total:5d}" if total else "    -")
        lines.append(f"  {unit:8s} {row[0]}   {row[1]}")

    lines.append("cover points:")
    user = {}
    for (kind, file, line, _, comment), count in merged.items():
        if kind == "v_user":
            name = comment or f"{file}:{line}"
            user[name] = user.get(name, 0) + count
    unhit = sorted(name for name, count in user.items() if count == 0)
    for name in sorted(user):
        lines.append(f"  {'hit ' if user[name] else 'MISS'} {user[name]:8d}  {name}")
    if not user:
        sys.exit("coverage: no cover points found")

    lines.append("exclusions:")
    for pattern, first, last, reason in rules:
        lines.append(f"  {pattern}:{first}-{last}  {reason}")

    report = "\n".join(lines)
    pathlib.Path(args.out).write_text(report + "\n")
    print(report)

    problems = []
    if missing:
        problems.append("runs without a coverage file: " + " ".join(missing))
    if failed:
        problems.append("runs that failed: " + ", ".join(failed))
    known = set(args.known.split())
    misses = short + [f"cover point {name}" for name in unhit]
    for miss in misses:
        tag = miss.split()[0] if not miss.startswith("cover point") else miss.split()[-1]
        if tag in known:
            print(f"known issue: {miss} below its limit")
        else:
            problems.append(f"{miss} below its limit")
    if problems:
        for problem in problems:
            print(f"coverage: {problem}")
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
