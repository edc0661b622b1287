#!/usr/bin/env python3
# =============================================================================
# equiv.py : prove a surviving mutant equivalent to the original
# =============================================================================
"""The mutated module is compared with the original by eqy, with the mutant's
file as the only difference. Exit 0 only on a proof."""
import argparse
import re
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run import load  # noqa: E402


def needed(source):
    """Files of the unit's folder that define the modules the top instantiates,
    followed through their own instances."""
    defined = {}
    for path in sorted(source.parent.glob("*.v")):
        for name in re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M):
            defined[name] = path
    files, todo = [], [source]
    while todo:
        text = todo.pop().read_text()
        for name in re.findall(r"^\s*(kkp_\w+)\s*(?:#|\w+\s*\()", text, re.M):
            path = defined.get(name)
            if path and path != source and path not in files:
                files.append(path)
                todo.append(path)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--build", default=str(ROOT / "build"))
    parser.add_argument("--depth", type=int, default=2)
    args = parser.parse_args()

    row = next(r for r in load(ROOT / "dv/mutants/mutants.tsv") if r["id"] == args.mutant)
    source = ROOT / row["file"]
    work = pathlib.Path(args.build, "equiv", row["id"]).resolve()
    work.mkdir(parents=True, exist_ok=True)

    text = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(text) or row["old"] not in text[index]:
        hits = [i for i, line in enumerate(text) if row["old"] in line]
        if len(hits) != 1:
            sys.exit(f"{row['id']}: line gone")
        index = hits[0]
    gate = list(text)
    gate[index] = gate[index].replace(row["old"], row["new"], 1)
    (work / "gold.v").write_text("".join(text))
    (work / "gate.v").write_text("".join(gate))

    top = source.stem
    include = ROOT / "rtl" / "include"
    others = " ".join(str(p) for p in needed(source))
    config = "\n".join([
        "[gold]",
        f"read_verilog -I{include} -I{source.parent} gold.v {others}",
        f"prep -top {top}",
        "memory_map",
        "",
        "[gate]",
        f"read_verilog -I{include} -I{source.parent} gate.v {others}",
        f"prep -top {top}",
        "memory_map",
        "",
        "[strategy sby]",
        "use sby",
        f"depth {args.depth}",
        "engine smtbmc bitwuzla",
        "",
    ])
    (work / "mutant.eqy").write_text(config)
    result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print(f"{row['id']}: {'proved equivalent' if proved else 'not proved'}")
    sys.exit(0 if proved else 1)


if __name__ == "__main__":
    main()
