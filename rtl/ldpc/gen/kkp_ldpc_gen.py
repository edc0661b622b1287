#!/usr/bin/env python3
# ============================================================================
# kkp_ldpc_gen.py : LDPC base matrix, edge order and hazard check
# ============================================================================

import argparse
import itertools
import pathlib
import sys

import numpy as np

# ----------------------------------------------------------------------------
# Code parameters
# ----------------------------------------------------------------------------
Z = 384
ROWS = 10
COLS = 96
INFO_COLS = 86
CIRCS = 279
SEED = 20261220
INFO_PER_ROW = [26, 25, 26, 25, 26, 24, 26, 26, 27, 27]

# ----------------------------------------------------------------------------
# Decoder pipeline, in cycles (kkp_ldpc_core)
# ----------------------------------------------------------------------------
# R is the cycle in which an edge's APP read is issued.
PIPE_ACC_READY = 5    # last read of a layer to its first variable-FIFO read
PIPE_FIFO_TO_WR = 2   # variable-FIFO read to APP write of the same edge
PIPE_FIFO_PUSH = 4    # APP read to variable-FIFO write
PIPE_MSG_READ = 2     # APP read to check-message store read
PIPE_NORM_VIS = 6     # last read of a layer to first cycle its norms are used
PIPE_MAG_WRITE = 6    # last read of a layer to its magnitude store write
FIFO_DEPTH = 64
SIM_ITERS = 6

ROOT = pathlib.Path(__file__).resolve().parents[3]
VH_PATH = ROOT / "rtl" / "ldpc" / "kkp_ldpc_tab.vh"
H_PATH = ROOT / "dv" / "model" / "kkp_ldpc_code.h"


class RuleError(Exception):
    pass


def check(cond, msg):
    if not cond:
        raise RuleError(msg)


def adjacent(r1, r2):
    return (r1 - r2) % ROWS in (1, ROWS - 1)


# ----------------------------------------------------------------------------
# Base matrix
# ----------------------------------------------------------------------------
def parity_part(a):
    """Row sets and shifts of parity columns 86 to 95."""
    cols = {INFO_COLS: {0: a, 5: 0, 9: a}}
    for j in range(1, 10):
        cols[INFO_COLS + j] = {j - 1: 0, j: 0}
    return cols


def pick_row_sets(rng):
    triples = [t for t in itertools.combinations(range(ROWS), 3)
               if not any(adjacent(x, y) for x, y in itertools.combinations(t, 2))]
    for _ in range(2000):
        need = list(INFO_PER_ROW)
        use = {t: 0 for t in triples}
        sets = []
        for col in range(INFO_COLS):
            left = INFO_COLS - col
            cand = [t for t in triples if all(need[r] > 0 for r in t)]
            if not cand:
                break
            score = np.array([sum(need[r] for r in t) * 4.0 / left - use[t]
                              for t in cand])
            best = np.flatnonzero(score >= score.max() - 0.5)
            t = cand[int(rng.choice(best))]
            for r in t:
                need[r] -= 1
            use[t] += 1
            sets.append(t)
        if len(sets) == INFO_COLS and not any(need):
            order = rng.permutation(INFO_COLS)
            return [sets[i] for i in order]
    raise RuleError("no row-set assignment meets the row degrees")


def build_matrix(rng):
    base = -np.ones((ROWS, COLS), dtype=np.int64)
    a = int(rng.randint(1, Z))
    diffs = {}

    def add_column(col, entries):
        for (r1, s1), (r2, s2) in itertools.combinations(sorted(entries.items()), 2):
            diffs.setdefault((r1, r2), set()).add((s1 - s2) % Z)
        for r, s in entries.items():
            base[r, col] = s

    for col, entries in parity_part(a).items():
        add_column(col, entries)

    for col, rows in enumerate(pick_row_sets(rng)):
        for _ in range(10000):
            shifts = {r: int(rng.randint(0, Z)) for r in rows}
            ok = all((shifts[r1] - shifts[r2]) % Z not in diffs.get((r1, r2), ())
                     for r1, r2 in itertools.combinations(sorted(rows), 2))
            if ok:
                add_column(col, shifts)
                break
        else:
            raise RuleError(f"column {col}: no 4-cycle-free shifts")
    return base, a


# ----------------------------------------------------------------------------
# Edge order
# ----------------------------------------------------------------------------
def edge_order(base, rng):
    layers = []
    for layer in range(ROWS):
        cols = [c for c in range(COLS) if base[layer, c] >= 0]
        nxt, prv = (layer + 1) % ROWS, (layer - 1) % ROWS
        nxt2, prv2 = (layer + 2) % ROWS, (layer - 2) % ROWS
        first = [c for c in cols if c >= INFO_COLS and base[nxt, c] >= 0]
        last = [c for c in cols if c >= INFO_COLS and base[prv, c] >= 0
                and c not in first]
        rest = [c for c in cols if c not in first and c not in last]
        early = [c for c in rest if base[nxt2, c] >= 0 and base[prv2, c] < 0]
        late = [c for c in rest if base[prv2, c] >= 0 and base[nxt2, c] < 0]
        both = [c for c in rest if base[prv2, c] >= 0 and base[nxt2, c] >= 0]
        free = [c for c in rest if c not in early + late + both]
        for group in (early, late, both, free):
            rng.shuffle(group)
        half = len(free) // 2
        order = first + early + free[:half] + both + free[half:] + late + last
        check(sorted(order) == cols, f"layer {layer}: edge order lost a column")
        layers.append(order)
    return layers


# ----------------------------------------------------------------------------
# Decoder schedule and hazards
# ----------------------------------------------------------------------------
def schedule(layers, iters):
    """Read and write cycle of every edge for a pass of iters iterations."""
    events = []
    read = 0
    fifo_free = None
    seq = 0
    for it in range(iters):
        for layer, order in enumerate(layers):
            d = len(order)
            reads = [read + p for p in range(d)]
            ready = reads[-1] + PIPE_ACC_READY
            fifo = ready if fifo_free is None else max(ready, fifo_free)
            fifo_free = fifo + d
            for p, col in enumerate(order):
                events.append(dict(it=it, layer=layer, pos=p, col=col, seq=seq,
                                   read=reads[p], fifo=fifo + p,
                                   write=fifo + p + PIPE_FIFO_TO_WR,
                                   last_read=reads[-1]))
                seq += 1
            read += d
    return events


def check_hazards(layers, iters):
    ev = schedule(layers, iters)
    report = {}

    # Every read of a column sees the write of the layer that read it before
    last = {}
    for e in ev:
        prev = last.get(e["col"])
        if prev is not None:
            check(prev["write"] < e["read"],
                  f"hazard: column {e['col']} read by layer {e['layer']} at "
                  f"{e['read']} with the write of layer {prev['layer']} "
                  f"pending until {prev['write']}")
        last[e["col"]] = e

    # One APP write per cycle, in read order
    writes = [e["write"] for e in ev]
    check(all(b > a for a, b in zip(writes, writes[1:])), "APP writes collide")

    # Variable FIFO: occupancy and one-cycle read/write address clash
    push = {e["read"] + PIPE_FIFO_PUSH: e["seq"] % FIFO_DEPTH for e in ev}
    pop = {e["fifo"]: e["seq"] % FIFO_DEPTH for e in ev}
    for t, addr in pop.items():
        check(push.get(t) != addr, f"variable FIFO address clash at {t}")
    occ = max(e["fifo"] - (e["read"] + PIPE_FIFO_PUSH) for e in ev)
    check(0 < occ < FIFO_DEPTH, f"variable FIFO lag {occ}")
    inflight = 0
    for t in range(max(pop) + 1):
        if t in push:
            inflight += 1
        if t in pop:
            inflight -= 1
        check(inflight <= FIFO_DEPTH, f"variable FIFO overflow at {t}")
    report["fifo_lag"] = occ

    # Ping-pong layer registers: layer L's norms outlive its write phase
    by_layer = {}
    for e in ev:
        by_layer.setdefault((e["it"], e["layer"]), []).append(e)
    keys = sorted(by_layer)
    for i, k in enumerate(keys[:-2]):
        cur, nxt2 = by_layer[k], by_layer[keys[i + 2]]
        last_use = cur[-1]["write"]
        check(last_use < nxt2[-1]["last_read"] + PIPE_NORM_VIS,
              f"layer {k}: norms overwritten before its write phase ends")

    # Check-message sign store, edge-addressed
    sign_rd = {e["read"] + PIPE_MSG_READ: e["seq"] % CIRCS for e in ev}
    for e in ev:
        check(sign_rd.get(e["write"]) != e["seq"] % CIRCS,
              f"sign store clash at {e['write']}")

    # Check-message magnitude store, layer-addressed
    mag_rd = {e["read"] + PIPE_MSG_READ: e["layer"] for e in ev}
    for k in keys:
        cur = by_layer[k]
        t = cur[-1]["last_read"] + PIPE_MAG_WRITE
        check(mag_rd.get(t) != k[1], f"magnitude store clash at {t}")

    slips = []
    for k in keys:
        cur = by_layer[k]
        slips.append(cur[0]["fifo"] - (cur[-1]["last_read"] + PIPE_ACC_READY))
    report["max_slip"] = max(slips)
    per_iter = by_layer[(1, 0)][0]["read"] - by_layer[(0, 0)][0]["read"]
    report["cycles_per_iteration"] = per_iter
    end = ev[-1]
    report["drain"] = end["write"] - end["read"]
    return report


# ----------------------------------------------------------------------------
# Code rules and an encoding self-test
# ----------------------------------------------------------------------------
def check_rules(base, a):
    check(base.shape == (ROWS, COLS), "base matrix shape")
    mask = base >= 0
    check(int(mask.sum()) == CIRCS, f"{int(mask.sum())} circulants, not {CIRCS}")
    for c in range(INFO_COLS):
        rows = np.flatnonzero(mask[:, c])
        check(len(rows) == 3, f"column {c} weight {len(rows)}")
        for r1, r2 in itertools.combinations(rows, 2):
            check(not adjacent(r1, r2), f"column {c} in adjacent rows {r1}, {r2}")
    expect = parity_part(a)
    for c in range(INFO_COLS, COLS):
        got = {int(r): int(base[r, c]) for r in np.flatnonzero(mask[:, c])}
        check(got == expect[c], f"parity column {c} is {got}")
    deg = mask.sum(axis=1)
    check(all(27 <= d <= 29 for d in deg), f"row degrees {list(deg)}")
    check(((base >= 0) <= (base < Z)).all(), "shift out of range")
    for c1, c2 in itertools.combinations(range(COLS), 2):
        rows = np.flatnonzero(mask[:, c1] & mask[:, c2])
        for r1, r2 in itertools.combinations(rows, 2):
            d1 = (base[r1, c1] - base[r2, c1]) % Z
            d2 = (base[r1, c2] - base[r2, c2]) % Z
            check(d1 != d2, f"4-cycle: columns {c1}, {c2}, rows {r1}, {r2}")


def rotate(x, s):
    """P^s x: element k of the result is x[(k + s) mod Z]."""
    return np.roll(x, -int(s))


def encode(base, a, info):
    lam = np.zeros((ROWS, Z), dtype=np.uint8)
    for r in range(ROWS):
        for c in range(INFO_COLS):
            if base[r, c] >= 0:
                lam[r] ^= rotate(info[c], base[r, c])
    p = np.zeros((10, Z), dtype=np.uint8)
    p[0] = np.bitwise_xor.reduce(lam, axis=0)
    p[1] = lam[0] ^ rotate(p[0], a)
    for j in range(1, 9):
        p[j + 1] = lam[j] ^ p[j] ^ (p[0] if j == 5 else 0)
    return np.vstack([info, p])


def syndrome(base, cw):
    syn = np.zeros((ROWS, Z), dtype=np.uint8)
    for r in range(ROWS):
        for c in range(COLS):
            if base[r, c] >= 0:
                syn[r] ^= rotate(cw[c], base[r, c])
    return syn


def check_encoding(base, a, rng):
    for _ in range(4):
        info = rng.randint(0, 2, size=(INFO_COLS, Z)).astype(np.uint8)
        cw = encode(base, a, info)
        check(not syndrome(base, cw).any(), "encoder output fails the syndrome")


# ----------------------------------------------------------------------------
# Output files
# ----------------------------------------------------------------------------
EDGE_W = 27
EDGE_SLOTS = 512   # edge index range, the entries past 278 are zero
COL_SLOT_W = 14


def edge_word(layer, pos, col, shift, first, last):
    return (col | shift << 7 | pos << 16 | first << 21 | last << 22 | layer << 23)


def edges_flat(layers, base):
    out = []
    for layer, order in enumerate(layers):
        for p, col in enumerate(order):
            out.append((layer, p, col, int(base[layer, col]),
                        int(p == 0), int(p == len(order) - 1)))
    return out


def write_vh(base, a, layers, report):
    edges = edges_flat(layers, base)
    lines = [
        "// " + "=" * 76,
        "// kkp_ldpc_tab.vh : generated LDPC shift and edge-order table",
        "// " + "=" * 76,
        "// Generated by rtl/ldpc/gen/kkp_ldpc_gen.py (seed %d); do not edit." % SEED,
        "",
        "// " + "-" * 75,
        "// Code and schedule",
        "// " + "-" * 75,
        "localparam integer KKP_LDPC_SHIFT_A   = %d;" % a,
        "localparam integer KKP_LDPC_EDGE_W    = %d;" % EDGE_W,
        "localparam integer KKP_LDPC_FIFO_DEPTH = %d;" % FIFO_DEPTH,
        "localparam integer KKP_LDPC_ITER_CYC  = %d;" % report["cycles_per_iteration"],
        "localparam integer KKP_LDPC_MAX_SLIP  = %d;" % report["max_slip"],
        "",
        "// Row degrees, row 0 in the low five bits",
        "localparam [%d:0] KKP_LDPC_DEG = {" % (5 * ROWS - 1),
    ]
    degs = [len(o) for o in layers]
    lines.append("  " + ", ".join("5'd%d" % d for d in reversed(degs)))
    lines.append("};")
    lines += [
        "",
        "// " + "-" * 75,
        "// Edges in decoding order, edge 0 in the low bits, zero past edge %d" % (CIRCS - 1),
        "//   [6:0] column  [15:7] shift  [20:16] position in layer",
        "//   [21] first of layer  [22] last of layer  [26:23] layer",
        "// " + "-" * 75,
        "localparam [%d:0] KKP_LDPC_EDGES = {" % (EDGE_W * EDGE_SLOTS - 1),
    ]
    words = ["%d'h%07x" % (EDGE_W, edge_word(*e)) for e in edges]
    words += ["%d'h%07x" % (EDGE_W, 0)] * (EDGE_SLOTS - CIRCS)
    rows = []
    rev = list(reversed(words))
    for i in range(0, len(rev), 6):
        rows.append("  " + ", ".join(rev[i:i + 6]))
    lines.append(",\n".join(rows))
    lines.append("};")

    # Column view for the encoder: up to three blocks per column, by row
    lines += [
        "",
        "// " + "-" * 75,
        "// Blocks of each column, column 0 in the low bits, three slots of %d bits" % COL_SLOT_W,
        "//   [13] present  [12:9] row  [8:0] shift, slots in row order",
        "// " + "-" * 75,
        "localparam integer KKP_LDPC_COL_SLOT_W = %d;" % COL_SLOT_W,
        "localparam [%d:0] KKP_LDPC_COLTAB = {" % (COLS * 3 * COL_SLOT_W - 1),
    ]
    slots = []
    for c in range(COLS):
        rows_c = [r for r in range(ROWS) if base[r, c] >= 0]
        for k in range(3):
            if k < len(rows_c):
                r = rows_c[k]
                slots.append(1 << 13 | r << 9 | int(base[r, c]))
            else:
                slots.append(0)
    words = ["%d'h%04x" % (COL_SLOT_W, w) for w in reversed(slots)]
    lines.append(",\n".join("  " + ", ".join(words[i:i + 6]) for i in range(0, len(words), 6)))
    lines.append("};")
    return "\n".join(lines) + "\n"


def write_h(base, a, layers):
    edges = edges_flat(layers, base)
    out = [
        "/* " + "=" * 76,
        " * kkp_ldpc_code.h : generated LDPC base matrix and edge order",
        " * " + "=" * 76 + " */",
        "/* Generated by rtl/ldpc/gen/kkp_ldpc_gen.py (seed %d); do not edit. */" % SEED,
        "",
        "#ifndef KKP_LDPC_CODE_H",
        "#define KKP_LDPC_CODE_H",
        "",
        "#define KKP_LDPC_Z          %d" % Z,
        "#define KKP_LDPC_ROWS       %d" % ROWS,
        "#define KKP_LDPC_COLS       %d" % COLS,
        "#define KKP_LDPC_INFO_COLS  %d" % INFO_COLS,
        "#define KKP_LDPC_CIRCS      %d" % CIRCS,
        "#define KKP_LDPC_SHIFT_A    %d" % a,
        "",
        "/* Shift of block (row, column), -1 for a zero block. */",
        "static const short kkp_ldpc_base[KKP_LDPC_ROWS][KKP_LDPC_COLS] = {",
    ]
    for r in range(ROWS):
        vals = [str(int(v)) for v in base[r]]
        chunks = [", ".join(vals[i:i + 16]) for i in range(0, COLS, 16)]
        out.append("  { " + ",\n    ".join(chunks) + " }" + ("," if r < ROWS - 1 else ""))
    out.append("};")
    out += ["", "/* First edge of each layer in the decoding order, and the end. */",
            "static const short kkp_ldpc_layer_start[KKP_LDPC_ROWS + 1] = {"]
    starts = [0]
    for o in layers:
        starts.append(starts[-1] + len(o))
    out.append("  " + ", ".join(str(s) for s in starts))
    out += ["};", "", "/* Column and shift of each edge in the decoding order. */",
            "static const unsigned char kkp_ldpc_edge_col[KKP_LDPC_CIRCS] = {"]
    cols = [str(e[2]) for e in edges]
    out.append(",\n".join("  " + ", ".join(cols[i:i + 16]) for i in range(0, CIRCS, 16)))
    out += ["};", "", "static const short kkp_ldpc_edge_shift[KKP_LDPC_CIRCS] = {"]
    shifts = [str(e[3]) for e in edges]
    out.append(",\n".join("  " + ", ".join(shifts[i:i + 16]) for i in range(0, CIRCS, 16)))
    out += ["};", "",
            "/* Fills the reference model's code structure when it is in scope. */",
            "#ifdef KKP_MDL_H",
            "static int kkp_code_from_table(kkp_code_t *code)",
            "{",
            "    int row;",
            "    int col;",
            "",
            "    for (row = 0; row < KKP_LDPC_ROWS; row++)",
            "        for (col = 0; col < KKP_LDPC_COLS; col++)",
            "            code->shift[row][col] = kkp_ldpc_base[row][col];",
            "    return 0;",
            "}",
            "#endif",
            "", "#endif", ""]
    return "\n".join(out)


def build():
    # The legacy generator keeps its stream across NumPy versions
    rng = np.random.RandomState(SEED)
    base, a = build_matrix(rng)
    check_rules(base, a)
    layers = edge_order(base, rng)
    report = check_hazards(layers, SIM_ITERS)
    check(report["cycles_per_iteration"] == CIRCS, "iteration is not 279 cycles")
    check_encoding(base, a, rng)

    # The hazard check must reject an order that reads shared columns early
    try:
        check_hazards([list(reversed(o)) for o in layers], 2)
    except RuleError:
        pass
    else:
        raise RuleError("hazard check accepts a reversed edge order")
    return base, a, layers, report


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--check", action="store_true",
                    help="verify the committed files instead of writing them")
    args = ap.parse_args()
    try:
        base, a, layers, report = build()
    except RuleError as err:
        print(f"kkp_ldpc_gen: FAIL: {err}")
        return 1
    vh = write_vh(base, a, layers, report)
    hh = write_h(base, a, layers)
    print("kkp_ldpc_gen: a=%d degrees=%s fifo_lag=%d max_slip=%d "
          "cycles_per_iteration=%d drain=%d" % (
              a, [len(o) for o in layers], report["fifo_lag"], report["max_slip"],
              report["cycles_per_iteration"], report["drain"]))
    if args.check:
        bad = [p for p, text in ((VH_PATH, vh), (H_PATH, hh))
               if not p.exists() or p.read_text() != text]
        for p in bad:
            print(f"kkp_ldpc_gen: FAIL: {p.relative_to(ROOT)} differs from the generator")
        if bad:
            return 1
        print("kkp_ldpc_gen: all rules and hazard checks hold, tables match")
        return 0
    VH_PATH.write_text(vh)
    H_PATH.write_text(hh)
    print("kkp_ldpc_gen: wrote %s and %s" % (VH_PATH.relative_to(ROOT),
                                            H_PATH.relative_to(ROOT)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
