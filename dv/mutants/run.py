#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
import argparse
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def load(table):
    lines = pathlib.Path(table).read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        hits = [i for i, text in enumerate(lines) if row["old"] in text]
        if len(hits) != 1:
            return "line gone"
        index = hits[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return None


def make(copy, build, target):
    return subprocess.run(["make", "--no-print-directory", "-C", str(copy), f"BUILD={build}", target],
                          capture_output=True, text=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--units", default=str(ROOT / "dv/mutants/units.txt"))
    args = parser.parse_args()

    joined = set(pathlib.Path(args.units).read_text().split())
    waived = {}
    waiver_file = ROOT / "dv/mutants/waivers.tsv"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines()[1:]:
            if line.strip():
                waived[line.split("\t")[0]] = line.split("\t")[1]

    equivalent = {}
    equivalent_file = ROOT / "dv/mutants/equivalent.tsv"
    if equivalent_file.exists():
        for line in equivalent_file.read_text().splitlines()[1:]:
            if line.strip():
                equivalent[line.split("\t")[0]] = line.split("\t")[1]

    killed, survived, errors = [], [], []
    for row in load(args.table):
        if row["unit"] not in joined:
            continue
        if row["id"] in equivalent:
            print(f"{row['id']} proved equivalent: {equivalent[row['id']]}")
            continue
        copy = (ROOT / args.build / "mutants" / row["id"]).resolve()
        shutil.rmtree(copy, ignore_errors=True)
        copy.mkdir(parents=True)
        for part in ROOT.iterdir():
            if part.name in ("build", ".git"):
                continue
            if part.is_dir():
                shutil.copytree(part, copy / part.name)
            else:
                shutil.copy(part, copy / part.name)
        problem = apply(copy, row)
        if problem:
            errors.append(f"{row['id']}: {problem}")
            continue
        build = copy / "build"
        tests = row["test"].split("+")
        if any(make(copy, build, f"elabtest-{test}").returncode != 0 for test in tests):
            errors.append(f"{row['id']}: does not build")
            continue
        outcome = {}
        for test in tests:
            make(copy, build, f"test-{test}")
            result_file = build / "test" / test / "result"
            outcome[test] = result_file.read_text().strip() if result_file.exists() else "MISSING"
            if outcome[test] == "FAIL":
                break
        catchers = [test for test, result in outcome.items() if result == "FAIL"]
        if "BUILDERR" in outcome.values():
            errors.append(f"{row['id']}: does not build")
        elif catchers:
            killed.append(row["id"])
            print(f"{row['id']} killed by {catchers[0]}")
        elif row["id"] in waived:
            print(f"{row['id']} survived, waived: {waived[row['id']]}")
        else:
            survived.append(f"{row['id']} ({', '.join(f'{k} {v}' for k, v in outcome.items())})")
            print(f"{row['id']} SURVIVED {row['test']}")
        shutil.rmtree(copy, ignore_errors=True)

    for line in errors:
        print(f"mutant error: {line}")
    print(f"mutants: {len(killed)} killed, {len(survived)} survived, {len(errors)} errors")
    sys.exit(1 if survived or errors else 0)


if __name__ == "__main__":
    main()
