#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines for one unit and append them to the table
# =============================================================================
"""Lines are drawn with shuf from the unit's RTL, half of them from control
logic, and each gets one fault from a fixed list of operators. Rows are only
ever appended; the table is committed before any run."""
import argparse
import pathlib
import random
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_to_minus", r"(?<=[\w\)\]]) \+ (?=[\w\(\{])", " - "),
    ("minus_to_plus", r"(?<=[\w\)\]]) - (?=[\w\(\{])", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("ge_to_gt", r">=", ">"),
    ("lt_to_le", r"(?<![<=]) < (?!=)", " <= "),
    ("drop_not", r"!(?=[\w\(])", ""),
    ("drop_invert", r"~(?=[\w\(])", ""),
]

CONTROL = re.compile(r"\b(if|case|state|_vld|_rdy|valid|ready|start|done|last|"
                     r"sof|eof|cnt|count|busy|full|empty|abort|_req|_gnt)\b|_vld|_rdy|_cnt|_state")


def added_lines(rel, since):
    """Line numbers of rel added or changed since the given revision."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", since, "--", str(rel)],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def candidates(unit, since=None):
    files = sorted((ROOT / "rtl" / unit).glob("*.v"))
    control, data = [], []
    for path in files:
        rel = path.relative_to(ROOT)
        fresh = added_lines(rel, since) if since else None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if fresh is not None and number not in fresh:
                continue
            body = text.split("//")[0]
            if not body.strip() or body.lstrip().startswith(("localparam", "parameter", "`", "for ")) \
                    or "for (" in body:
                continue
            ops = [op for op in OPERATORS if re.search(op[1], body)]
            if not ops:
                continue
            entry = f"{rel}:{number}"
            (control if CONTROL.search(body) else data).append(entry)
    return control, data


def shuf(entries, count, seed):
    if count <= 0 or not entries:
        return []
    source = ROOT / "build" / "mutants" / f"seed_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes(random.Random(seed).getrandbits(8) for _ in range(1 << 16)))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(entries) + "\n", capture_output=True,
                         text=True, check=True).stdout
    return out.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--since", help="draw only from lines added since this revision")
    args = parser.parse_args()

    control, data = candidates(args.unit, args.since)
    half = (args.count + 1) // 2
    picks = [(e, "control") for e in shuf(control, half, args.seed)]
    picks += [(e, "data") for e in shuf(data, args.count - len(picks), args.seed + 1)]

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = TABLE.read_text().splitlines()[1:]
    next_id = 1 + max([int(r.split("\t")[0][1:]) for r in rows] or [0])
    rng = random.Random(args.seed + 2)
    with TABLE.open("a") as table:
        for entry, kind in picks:
            file, number = entry.rsplit(":", 1)
            text = (ROOT / file).read_text().splitlines()[int(number) - 1]
            body = text.split("//")[0]
            ops = [op for op in OPERATORS if re.search(op[1], body)]
            name, pattern, repl = ops[rng.randrange(len(ops))]
            old = body.strip()
            new = re.sub(pattern, repl, old, count=1)
            table.write(f"M{next_id:02d}\t{args.unit}\t{file}\t{number}\t{kind}\t{old}\t{new}\t{args.test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
