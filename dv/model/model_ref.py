#!/usr/bin/env python3
# =============================================================================
# model_ref.py : independent reference values for the model self-tests
# =============================================================================
"""Recomputes, from the Kokopu-RDC Interface Specification alone, the values
that the C model's self-tests dump, and exits non-zero on any mismatch."""
import re
import sys

Z = 384
USER_BITS = 32768
INFO_BITS = 33024


# -----------------------------------------------------------------------------
# Sector information bits
# -----------------------------------------------------------------------------
def crc32_lba(bits, lba):
    reg = (~lba) & 0xFFFFFFFF
    for bit in bits:
        feedback = ((reg >> 31) & 1) ^ bit
        reg = (reg << 1) & 0xFFFFFFFF
        if feedback:
            reg ^= 0x04C11DB7
    return reg


def scrambler(count):
    seq = [1] * 23
    for i in range(count):
        seq.append(seq[-18] ^ seq[-23])
    return seq[23:]


def user_bits(beats):
    return [(beats[i // 64] >> (i % 64)) & 1 for i in range(USER_BITS)]


def info_bits(beats, lba):
    bits = user_bits(beats)
    crc = crc32_lba(bits, lba)
    bits += [(crc >> (31 - k)) & 1 for k in range(32)]
    bits += [0] * (INFO_BITS - len(bits))
    return [b ^ s for b, s in zip(bits, scrambler(INFO_BITS))]


def bits_to_hex(bits):
    out = []
    for k in range(0, len(bits), 4):
        nibble = bits[k] | bits[k + 1] << 1 | bits[k + 2] << 2 | bits[k + 3] << 3
        out.append("%x" % nibble)
    return "".join(out)


def hex_to_bits(text):
    bits = []
    for char in text:
        value = int(char, 16)
        bits += [(value >> k) & 1 for k in range(4)]
    return bits


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_crc(path):
    """Lines: 'crc LBA CRC BEAT0 ... BEAT511', 'scr HEX', 'info LBA HEX'."""
    beats_of = {}
    failures = 0
    checked = 0
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "crc":
            lba = int(fields[1], 16)
            beats = [int(x, 16) for x in fields[3:]]
            assert len(beats) == 512
            beats_of[lba] = beats
            want = crc32_lba(user_bits(beats), lba)
            got = int(fields[2], 16)
            checked += 1
            if want != got:
                failures += 1
                print("crc mismatch lba %x: model %08x reference %08x" % (lba, got, want))
        elif fields[0] == "scr":
            want = bits_to_hex(scrambler(INFO_BITS))
            checked += 1
            if fields[1] != want:
                failures += 1
                print("scrambler mismatch")
        elif fields[0] == "info":
            lba = int(fields[1], 16)
            want = bits_to_hex(info_bits(beats_of[lba], lba))
            checked += 1
            if fields[2] != want:
                failures += 1
                print("information bits mismatch lba %x" % lba)
    print("reference checked %d values, %d mismatches" % (checked, failures))
    return failures == 0 and checked > 0


def parse_base(header):
    text = open(header).read()
    body = re.search(r"kkp_ldpc_base\[[^]]*\]\[[^]]*\]\s*=\s*\{(.*?)\};", text, re.S).group(1)
    values = [int(v) for v in re.findall(r"-?\d+", body)]
    assert len(values) == 10 * 96
    return [values[r * 96:(r + 1) * 96] for r in range(10)]


def check_ldpc(path, header):
    """Lines: 'cw HEX' with 36,864 codeword bits; every check must hold."""
    base = parse_base(header)
    checked = 0
    failures = 0
    for line in open(path):
        fields = line.split()
        if not fields or fields[0] != "cw":
            continue
        bits = hex_to_bits(fields[1])
        unsat = 0
        for row in range(10):
            for m in range(Z):
                parity = 0
                for col in range(96):
                    shift = base[row][col]
                    if shift >= 0:
                        parity ^= bits[col * Z + (m + shift) % Z]
                unsat += parity
        checked += 1
        if unsat:
            failures += 1
            print("codeword %d: %d unsatisfied checks" % (checked, unsat))
    print("reference checked %d codewords, %d failing" % (checked, failures))
    return failures == 0 and checked > 0


def field(value, lsb):
    return value << lsb


def check_cmd(path):
    """Lines: 'apb ADDR DATA', 'cmd WORD' from the customer's lines."""
    # default seed: tap 3 of reader 0 at 1.0, bits 88 to 95 of the entry
    step = round(2 ** 22 / 0.9375)
    want = [
        ("apb", 0x0A0, step | field(3, 24) | field(1, 31)),
        ("apb", 0x0A4, 32 | field(40, 8) | field(12, 16)),
        ("apb", 0x0A8, field(64, 24)),
        ("apb", 0x0AC, 0),
        ("apb", 0x0B0, 0),
        ("apb", 0x0B4, 0),
        ("apb", 0x0B8, 0),
        ("apb", 0x0BC, 0),
        ("apb", 0x080, 14),
        ("cmd", field(1, 60) | field(14, 54) | field(32, 45) | field(1, 44) | field(9, 36)
         | field(1874, 23), None),
        ("cmd", 14 << 16, None),
        ("cmd", field(2, 60) | field(14, 54) | field(32, 45) | field(1, 44) | field(9, 36)
         | field(1874, 23), None),
        ("cmd", 14 << 16, None),
        ("cmd", field(3, 60) | field(417, 44), None),
        ("apb", 0x0C0, 1),
    ]
    got = []
    for line in open(path):
        fields = line.split()
        if fields and fields[0] in ("apb", "cmd"):
            values = tuple(int(x, 16) for x in fields[1:])
            got.append((fields[0],) + values + ((None,) if fields[0] == "cmd" else ()))
    failures = 0
    for index, expected in enumerate(want):
        if index >= len(got) or got[index] != expected:
            failures += 1
            print("action %d: model %s reference %s" % (
                index, got[index] if index < len(got) else "missing", expected))
    if len(got) != len(want):
        failures += 1
        print("model gave %d actions, reference %d" % (len(got), len(want)))
    print("reference checked %d actions, %d mismatches" % (len(want), failures))
    return failures == 0


if __name__ == "__main__":
    mode = sys.argv[1]
    if mode == "crc":
        ok = check_crc(sys.argv[2])
    elif mode == "ldpc":
        ok = check_ldpc(sys.argv[2], sys.argv[3])
    elif mode == "cmd":
        ok = check_cmd(sys.argv[2])
    else:
        ok = False
        print("unknown mode %s" % mode)
    sys.exit(0 if ok else 1)
