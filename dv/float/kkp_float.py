# =============================================================================
# kkp_float.py : floating-point model of the read chain
# =============================================================================

import math
import os
import re
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
CODE_HEADER = os.path.join(HERE, "..", "model", "kkp_ldpc_code.h")

# -----------------------------------------------------------------------------
# Sector format
# -----------------------------------------------------------------------------
Z = 384
ROWS = 10
COLS = 96
CW_BITS = 36864
INFO_BITS = 33024
USER_BITS = 32768
PRE_BITS = 128
MARK_BITS = 32
SM1 = 0x80F5B4A3
SM2 = 0x548C1BE0
SM2_GAP = 1024
CRC_POLY = 0x04C11DB7
LANES = 8

# Packed bauds of a fragment start with the decision delay's old bauds
PACKED_LAG = 8

# Cycles from a decision to the loop gains it switches, through the gearbox
# and the sync-mark detector
TRACK_DELAY = 3

# Cycles from a block to the loop update its decisions make
LOOP_LATENCY = 10

# LOOP_GAIN fields of timing recovery, as (lowest bit, width)
LOOP_FIELDS = dict(kp_acq=(0, 5), ki_acq=(5, 5), kp_trk=(10, 5), ki_trk=(15, 5),
                   acq_len=(28, 4))
INTERP_OFFSETS = np.arange(-2, 4)


@dataclass
class Config:
    ratio: float = 0.9375
    target: tuple = (1.0, 1.25, 0.375)
    taps: tuple = (-0.0532, 0.1156, -0.4574, 0.5011, 0.6616, -0.1714,
                   -0.0795, 0.0035, -0.0128, -0.0057, -0.0003, -0.0091)
    pref: float = 48.0
    loop_gain: int = 0xF0069944
    mm_start: int = 136
    sm_thr: int = 2
    sm_run: int = 32
    sm_pre_win: int = 150
    sm1_win: int = 160
    sm2_win: int = 160
    iters: int = 4
    budget: int = 1
    # Noise predictor per pattern: p1, p2 and the noise deviation in target
    # units. None gives the plain Euclidean metric with deviation sigma.
    predictor: object = None
    sigma: float = 0.25


# -----------------------------------------------------------------------------
# Code, scrambler and CRC
# -----------------------------------------------------------------------------
def load_base():
    text = open(CODE_HEADER).read()
    body = re.search(r"kkp_ldpc_base\[[^]]*\]\[[^]]*\]\s*=\s*\{(.*?)\};", text, re.S)
    values = [int(v) for v in re.findall(r"-?\d+", body.group(1))]
    return np.array(values, dtype=np.int64).reshape(ROWS, COLS)


def scrambler(count):
    reg = [1] * 23
    seq = np.zeros(count, dtype=np.uint8)
    for i in range(count):
        bit = reg[-18] ^ reg[-23]
        seq[i] = bit
        reg.append(bit)
        reg.pop(0)
    return seq


def crc_table():
    table = []
    for byte in range(256):
        reg = byte << 24
        for _ in range(8):
            reg = ((reg << 1) ^ CRC_POLY if reg & 0x80000000 else reg << 1) & 0xFFFFFFFF
        table.append(reg)
    return table


CRC_TABLE = crc_table()


def crc_bits(bits, lba):
    """CRC of a bit sequence, first bit first, a byte at a time."""
    reg = (~lba) & 0xFFFFFFFF
    bits = np.asarray(bits, dtype=np.uint8)
    whole = len(bits) // 8 * 8
    for byte in np.packbits(bits[:whole]).tolist():
        reg = ((reg << 8) & 0xFFFFFFFF) ^ CRC_TABLE[(reg >> 24) ^ byte]
    for bit in bits[whole:]:
        feedback = ((reg >> 31) & 1) ^ int(bit)
        reg = (reg << 1) & 0xFFFFFFFF
        if feedback:
            reg ^= CRC_POLY
    return reg


class Code:
    def __init__(self):
        self.base = load_base()
        self.scramble = scrambler(INFO_BITS)
        self.layers = []
        for row in range(ROWS):
            cols = np.nonzero(self.base[row] >= 0)[0]
            rows = np.arange(Z)
            index = np.stack([c * Z + (rows + self.base[row, c]) % Z for c in cols])
            self.layers.append(index)

    def unsat(self, hard):
        total = 0
        for index in self.layers:
            total += int(np.count_nonzero(np.bitwise_xor.reduce(hard[index], axis=0)))
        return total

    def crc_ok(self, info, lba):
        received = 0
        for j in range(32):
            received |= int(info[USER_BITS + j]) << (31 - j)
        return crc_bits(info[:USER_BITS], lba) == received


_CODE = None


def code():
    global _CODE
    if _CODE is None:
        _CODE = Code()
    return _CODE


# -----------------------------------------------------------------------------
# Layered normalized min-sum
# -----------------------------------------------------------------------------
NORM = 0.75
CLEAN_LAYERS = 10


def ldpc_decode(channel, lba, iters):
    c = code()
    app = channel.astype(np.float64).copy()
    messages = [np.zeros(index.shape) for index in c.layers]
    clean = 0
    stopped = False
    used = max(iters, 1)
    for iteration in range(max(iters, 1)):
        for layer, index in enumerate(c.layers):
            aligned = app[index]
            v = aligned - messages[layer]
            vote = v >= 0
            hard_in = aligned >= 0
            magnitude = np.abs(v)
            order = np.argsort(magnitude, axis=0)
            first = order[0]
            rows = np.arange(Z)
            min1 = magnitude[first, rows]
            min2 = magnitude[order[1], rows]
            parity = np.bitwise_xor.reduce(vote, axis=0)
            check_fail = np.bitwise_xor.reduce(hard_in, axis=0)
            size = NORM * np.where(np.arange(len(index))[:, None] == first[None, :],
                                   min2[None, :], min1[None, :])
            sign = np.where(parity[None, :] ^ vote, 1.0, -1.0)
            new = sign * size
            updated = v + new
            changed = np.any((updated >= 0) != hard_in)
            app[index] = updated
            messages[layer] = new
            if not check_fail.any() and not changed:
                clean += 1
            else:
                clean = 0
            if clean >= CLEAN_LAYERS:
                stopped = True
                used = iteration + 1
                break
        if stopped:
            break
    hard = (app >= 0).astype(np.uint8)
    unsat = 0 if stopped else c.unsat(hard)
    info = hard[:INFO_BITS] ^ c.scramble
    return dict(ok=unsat == 0, crc_ok=c.crc_ok(info, lba), unsat=unsat, iters=used,
                info=info, app=app)


# -----------------------------------------------------------------------------
# Front end and acquisition
# -----------------------------------------------------------------------------
def loop_field(word, name):
    low, width = LOOP_FIELDS[name]
    return (word >> low) & ((1 << width) - 1)


def lanczos(v):
    return np.sinc(v) * np.sinc(v / 3.0)


def window_vectors(x, windows, f0):
    """Angle in turns, magnitude and mean of each preamble window."""
    n = np.arange(32)
    angle, magnitude, mean = [], [], []
    for start in windows:
        seg = x[start:start + 32].astype(np.float64)
        if len(seg) < 32:
            angle.append(0.0)
            magnitude.append(0.0)
            mean.append(0.0)
            continue
        vector = np.sum((seg - seg.mean()) * np.exp(-2j * np.pi * f0 * (start + n)))
        angle.append(np.angle(vector) / (2 * np.pi))
        magnitude.append(np.abs(vector))
        mean.append(seg.mean())
    return angle, magnitude, mean


def wrap(turns):
    return (turns + 0.5) % 1.0 - 0.5


# Estimator windows on a grid of 16 bits, the guaranteed ones inside the preamble
WINDOWS = 11
GUARANTEED = (4, 5, 6)

# Window magnitudes in the units of the block's estimator (basis tables scaled
# by 127 and the CORDIC gain), for its absolute floor and weight scale
CORDIC_GAIN = float(np.prod([math.sqrt(1.0 + 4.0 ** -i) for i in range(14)]))
MAGNITUDE_SCALE = 127.0 * CORDIC_GAIN
MAGNITUDE_FLOOR = 64.0
WEIGHT_LIMIT = 255.0

# Window set: magnitude against the reference and angle against the line
# through the guaranteed windows, in turns
SET_MAGNITUDE = 0.75
SET_MAGNITUDE_ALONE = 15.0 / 16.0
SET_ANGLE = 1.0 / 16.0
OUTLIER_ANGLE = 1.0 / 64.0

# Frequency load limit as a fraction of the step, the warm-start weight of a new
# estimate, and the blocks from the phase window's centre to the warm start
LOAD_LIMIT = 1.0 / 128.0
WARM_WEIGHT = 0.25
WARM_DELAY = 2


def fit_moments(x, psi, w):
    s0, s1, s2 = np.sum(w), np.sum(w * x), np.sum(w * x * x)
    t0, t1 = np.sum(w * psi), np.sum(w * x * psi)
    return s0, s1, s2, t0, t1


def common_slope(moments):
    """Least-squares slope shared by the readers' lines, turns per sample."""
    numerator = sum(s0 * t1 - s1 * t0 for s0, s1, s2, t0, t1 in moments)
    denominator = sum(s0 * s2 - s1 * s1 for s0, s1, s2, t0, t1 in moments)
    return numerator / denominator if denominator > 0 else None


def phase_member(members):
    """Position in an ascending window list of the phase window."""
    guaranteed = [i for i, k in enumerate(members) if k in GUARANTEED]
    return guaranteed[-1] if guaranteed else len(members) - 1


def acquire(readers, cfg):
    """Gain, DC, step and first baud instant from the preamble windows."""
    step = 1.0 / cfg.ratio
    f0 = cfg.ratio / 4.0
    windows = [math.ceil(16 * k * step) for k in range(WINDOWS)]
    vectors = [window_vectors(x, windows, f0) for x in readers]
    angle, magnitude, sums = vectors[0]
    scaled = np.asarray(magnitude) * MAGNITUDE_SCALE

    # Gain and DC from windows 4 and 6
    amplitude = 2.0 * (magnitude[4] + magnitude[6]) / 2.0 / 32.0
    dc = (sums[4] + sums[6]) / 2.0
    gain = cfg.pref / amplitude if amplitude > 0 else 1.0

    # Reader 0's window set
    base = [k for k in GUARANTEED if scaled[k] >= MAGNITUDE_FLOOR]
    members = set(base)
    if base:
        reference = min(scaled[k] for k in base)
    else:
        reference = max(scaled)
    for k in range(WINDOWS):
        if k in members or scaled[k] < MAGNITUDE_FLOOR:
            continue
        if len(base) >= 2:
            lo, hi = base[0], base[-1]
            advance = wrap(angle[hi] - angle[lo]) / (hi - lo)
            deviation = wrap(angle[k] - angle[lo] - (k - lo) * advance)
            if scaled[k] >= SET_MAGNITUDE * reference and abs(deviation) <= SET_ANGLE:
                members.add(k)
        elif scaled[k] >= SET_MAGNITUDE_ALONE * reference:
            members.add(k)
    chosen = sorted(members)

    # Phase-slope fit over every reader, on reader 0's anchor
    shift = max(0, math.floor(math.log2(reference)) - 7) if reference > 0 else 0
    lines = []
    for theta, mags, _ in vectors:
        if len(chosen) < 2:
            continue
        anchor = chosen[0]
        x = np.array([windows[k] - windows[anchor] for k in chosen], dtype=np.float64)
        psi = np.array([wrap(theta[k] - theta[anchor]) for k in chosen])
        w = np.minimum(np.array([mags[k] for k in chosen]) * MAGNITUDE_SCALE / 2.0 ** shift,
                       WEIGHT_LIMIT)
        lines.append((x, psi, w, np.array(chosen)))
    slope = common_slope([fit_moments(*line[:3]) for line in lines]) if lines else None
    valid = slope is not None

    # Drop the end window that departs furthest from the line fitted without it
    if valid and len(chosen) >= 3:
        best = None
        for end in (chosen[0], chosen[-1]):
            reduced = [tuple(part[line[3] != end] for part in line) for line in lines]
            refit = common_slope([fit_moments(*line[:3]) for line in reduced
                                  if len(line[0]) >= 2]) or 0.0
            s0, s1, _, t0, _ = fit_moments(*reduced[0][:3])
            at = chosen.index(end)
            x_end, psi_end = lines[0][0][at], lines[0][1][at]
            departure = abs(s0 * psi_end - t0 - refit * (s0 * x_end - s1)) / s0
            if departure > OUTLIER_ANGLE and (best is None or departure > best[0]):
                best = (departure, reduced, refit)
        if best is not None:
            lines, slope = best[1], best[2]

    # Frequency load, first order in the slope and held near the step
    integ = 0.0
    if valid:
        integ = float(np.clip(-4.0 * slope * step * step, -LOAD_LIMIT * step,
                              LOAD_LIMIT * step))
    step_load = step + integ

    # Zero phase from reader 0's fitted line at its highest guaranteed window,
    # or at its highest window when the set holds no guaranteed one
    if lines:
        x, psi, w, index = lines[0]
        s0, s1, _, t0, _ = fit_moments(x, psi, w)
        at = phase_member(index)
        phase_window = int(index[at])
        theta = angle[chosen[0]] + (t0 + (slope or 0.0) * (s0 * x[at] - s1)) / s0
    elif chosen:
        phase_window = chosen[phase_member(chosen)]
        theta = angle[phase_window]
    else:
        return dict(dc=dc, gain=gain, step=step_load, integ=integ, valid=valid,
                    position=0.0, first=-1, last=-1, centre=0)
    centre = windows[phase_window] + 16
    psi = (theta + f0 * centre) % 1.0
    fraction = (0.5 - 4.0 * psi) % 1.0
    whole = math.floor(centre * cfg.ratio + fraction)
    position = centre + (fraction - whole) * step_load
    if position < 0:
        position += step_load
    return dict(dc=dc, gain=gain, step=step_load, integ=integ, valid=valid,
                position=position, first=chosen[0], last=phase_window, centre=centre)


# -----------------------------------------------------------------------------
# Loop detector
# -----------------------------------------------------------------------------
LOOP_SYMBOLS = np.array([[a, b, c] for a in (1.0, -1.0) for b in (1.0, -1.0)
                         for c in (1.0, -1.0)])
LOOP_FROM = np.arange(8) % 4
LOOP_TO = np.arange(8) // 2


def loop_decisions(window, target):
    """Decide the baud at position 6 of each row of a (count, 12) window."""
    ideal = LOOP_SYMBOLS @ np.asarray(target)
    # Branch (a, b, c) is index 4a + 2b + c with 0 for +1. States are (a, b).
    metric = np.abs(window[:, :, None] - ideal[None, None, :])
    forward = np.zeros((window.shape[0], 4))
    for k in range(7):
        candidates = forward[:, LOOP_FROM] + metric[:, k]
        forward = np.minimum(candidates[:, 0::2], candidates[:, 1::2])
    backward = np.zeros((window.shape[0], 4))
    for k in range(11, 6, -1):
        candidates = metric[:, k] + backward[:, LOOP_TO]
        backward = np.minimum(candidates[:, :4], candidates[:, 4:])
    total = forward + backward
    one = total[:, :2].min(axis=1)
    zero = total[:, 2:].min(axis=1)
    return np.where(one < zero, 1.0, -1.0)


# -----------------------------------------------------------------------------
# Sync marks
# -----------------------------------------------------------------------------
def mark_bits(mark):
    return np.array([(mark >> (31 - j)) & 1 for j in range(32)], dtype=np.int64)


class SyncMarks:
    IDLE, PREAMBLE, MARK1, MARK2 = range(4)

    def __init__(self, cfg):
        self.cfg = cfg
        self.phase = self.PREAMBLE
        self.run = 0
        self.preamble = None
        self.track = False
        self.align = None
        self.recovered = False
        self.decisions = [0] * PACKED_LAG
        self.sm1 = mark_bits(SM1)
        self.sm2 = mark_bits(SM2)

    def matched(self, mark, end):
        if end < 31:
            return False
        window = np.array(self.decisions[end - 31:end + 1])
        return int(np.count_nonzero(window != mark)) <= self.cfg.sm_thr

    def push(self, bit):
        """Take the decision of the next packed index (1 for +1)."""
        k = len(self.decisions)
        self.decisions.append(bit)
        cfg = self.cfg
        if self.phase == self.PREAMBLE:
            if k >= 2 and self.decisions[k] != self.decisions[k - 2]:
                self.run += 1
            else:
                self.run = 0
            if self.run >= max(cfg.sm_run, 1) and k < cfg.sm_pre_win:
                self.preamble = k
                self.phase = self.MARK1
            elif k >= cfg.sm_pre_win - 1:
                self.phase = self.IDLE
                self.track = True
        elif self.phase == self.MARK1:
            p = self.preamble
            if p + 31 <= k < p + 31 + cfg.sm1_win and self.matched(self.sm1, k):
                self.align = k + 1
                self.track = True
                self.phase = self.IDLE
            elif k >= p + 30 + cfg.sm1_win:
                self.track = True
                self.phase = self.MARK2
        elif self.phase == self.MARK2:
            p = self.preamble
            if p + 1087 <= k < p + 1087 + cfg.sm2_win and self.matched(self.sm2, k):
                self.align = k - 1055
                self.recovered = True
                self.phase = self.IDLE
            elif k >= p + 1086 + cfg.sm2_win:
                self.phase = self.IDLE


# -----------------------------------------------------------------------------
# Timing recovery, equalizer and loop detector in one cycle loop
# -----------------------------------------------------------------------------
def equalize(bauds, taps, scale=32.0):
    """y[n] = sum of w[k] x[n+3-k] in target units."""
    padded = np.concatenate([bauds, np.zeros(3)])
    full = np.convolve(padded, np.asarray(taps))
    return full[3:3 + len(bauds)] / scale


def interpolate(padded, instants):
    """Lanczos interpolation at the given sample instants, unit DC gain."""
    base = np.floor(instants).astype(np.int64)
    offsets = base[:, None] + INTERP_OFFSETS[None, :]
    weights = lanczos(offsets - instants[:, None])
    return np.sum(weights * padded[offsets + 8], axis=1) / weights.sum(axis=1)


def read_fragment(adc, cfg, warm=None):
    """Resample, equalize and decide one fragment of ADC samples.

    warm is the loop integrator at the end of the command's previous fragment
    when that fragment found a sync mark, and None for a cold start.
    """
    # The block registers the read gate once before the front end, so its
    # fragment starts with the ADC cycle after the gate rises.
    adc = adc[LANES:]
    readers = [adc[:, r].astype(np.float64) for r in range(adc.shape[1])]
    acq = acquire(readers, cfg)
    fe = (readers[0] - acq["dc"]) * acq["gain"]
    g0, g1, g2 = cfg.target
    taps = np.asarray(cfg.taps)
    gains = {name: loop_field(cfg.loop_gain, name) for name in LOOP_FIELDS}
    prop_acq = 2.0 ** (-4 - gains["kp_acq"]) if gains["kp_acq"] else 0.0
    integ_acq = 2.0 ** (-6 - gains["ki_acq"]) if gains["ki_acq"] else 0.0
    prop_trk = 2.0 ** (-4 - gains["kp_trk"]) if gains["kp_trk"] else 0.0
    integ_trk = 2.0 ** (-6 - gains["ki_trk"]) if gains["ki_trk"] else 0.0

    # With acq_len set, the tracking gains start with the errors of the decision
    # cycle that takes the loop past baud mm_start + 32 acq_len
    schedule_baud = cfg.mm_start - 1 + 32 * gains["acq_len"] if gains["acq_len"] else None

    step_fragment = 1.0 / cfg.ratio
    integ = acq["integ"]
    step = acq["step"]
    instant = acq["position"]
    blocks = len(fe) // LANES
    capacity = len(fe) + 64
    bauds = np.zeros(capacity)
    instants_all = np.zeros(capacity)
    eq = np.zeros(capacity + 12)
    decisions = np.zeros(capacity + 3)
    decision_block = np.zeros(capacity, dtype=np.int64)
    errors = np.zeros(blocks + LOOP_LATENCY + 2)
    padded = np.concatenate([np.zeros(8), fe, np.zeros(8)])
    sync = SyncMarks(cfg)
    state = dict(count=0, decided=0, track_block=None)
    tracking_from = None

    def decide():
        """Decisions, sync marks and timing errors of every baud that can be decided."""
        decided = state["decided"]
        decide_to = state["count"] - 8
        if decide_to <= decided:
            return
        lo = max(decided - 6 - 3, 0)
        hi = decide_to + 6
        if lo >= 8:
            segment = bauds[lo - 8:hi + 3]
        else:
            segment = np.concatenate([np.zeros(8 - lo), bauds[:hi + 3]])
        eq[lo + 6:hi + 6] = np.convolve(segment, taps)[11:11 + hi - lo] / 32.0
        todo = np.arange(decided, decide_to)
        window = eq[todo[:, None] + np.arange(12)[None, :]]
        new = loop_decisions(window, cfg.target)
        decisions[todo + 3] = new
        for m, a in zip(todo, new):
            if sync.phase == SyncMarks.IDLE:
                break
            sync.push(1 if a > 0 else 0)
            if sync.track and state["track_block"] is None:
                state["track_block"] = int(decision_block[m + 8])
        taken = todo[todo + PACKED_LAG >= cfg.mm_start]
        taken = taken[taken >= 3]
        if len(taken):
            d = decisions
            y_now = eq[taken + 6]
            y_prev = eq[taken + 5]
            x_now = g0 * d[taken + 3] + g1 * d[taken + 2] + g2 * d[taken + 1]
            x_prev = g0 * d[taken + 2] + g1 * d[taken + 1] + g2 * d[taken]
            np.add.at(errors, decision_block[taken + 8], y_now * x_prev - y_prev * x_now)
        state["decided"] = decide_to

    # A block uses the errors of the block LOOP_LATENCY earlier, so every baud
    # of a chunk of LOOP_LATENCY blocks is placed before any of them is decided.
    for first in range(0, blocks, LOOP_LATENCY):
        decide()
        chunk = []
        chunk_block = []
        for block in range(first, min(first + LOOP_LATENCY, blocks)):
            # A warm start replaces the integrator once the phase window has passed
            if block == acq["centre"] // LANES + WARM_DELAY and warm is not None:
                integ = warm + WARM_WEIGHT * (acq["integ"] - warm) if acq["valid"] else warm
                step = step_fragment + integ
            if block >= LOOP_LATENCY:
                cycle = block - LOOP_LATENCY
                if schedule_baud is not None:
                    tracking = schedule_baud < state["count"] and \
                        decision_block[schedule_baud] <= cycle
                else:
                    track_block = state["track_block"]
                    tracking = track_block is not None and track_block + TRACK_DELAY <= cycle
                if tracking and tracking_from is None:
                    tracking_from = cycle
                prop, gain = (prop_trk, integ_trk) if tracking else (prop_acq, integ_acq)
                error = errors[block - LOOP_LATENCY]
                instant += error * prop
                integ += error * gain
                step = step_fragment + integ

            limit = LANES * block + LANES - 3
            if instant < limit:
                number = int(math.ceil((limit - instant) / step))
                placed = [instant + step * k for k in range(number)]
                placed = [v for v in placed if v < limit]
                chunk.extend(placed)
                chunk_block.extend([block] * len(placed))
                instant = placed[-1] + step
        if chunk:
            count = state["count"]
            placed = np.array(chunk)
            bauds[count:count + len(chunk)] = interpolate(padded, placed)
            instants_all[count:count + len(chunk)] = placed
            decision_block[count:count + len(chunk)] = chunk_block
            state["count"] = count + len(chunk)
    decide()

    count = state["count"]
    decided = state["decided"]
    bauds = bauds[:count]
    y = equalize(bauds, taps)
    align = None if sync.align is None else sync.align - PACKED_LAG
    return dict(bauds=bauds, y=y, decisions=decisions[3:3 + decided], align=align,
                recovered=sync.recovered, acq=acq, instants=instants_all[:count],
                integ=integ, blocks=decision_block[:count], tracking_from=tracking_from,
                track_block=state["track_block"])


# -----------------------------------------------------------------------------
# Soft detector
# -----------------------------------------------------------------------------
WINDOW = 32
BRANCHES = np.arange(32)
BRANCH_BITS = (BRANCHES[:, None] >> np.arange(5)[None, :]) & 1
BRANCH_SYMBOLS = 2.0 * BRANCH_BITS - 1.0
FROM_STATE = BRANCHES >> 1
TO_STATE = BRANCHES % 16
PATTERN = BRANCHES % 8


def branch_metrics(y, prior, cfg):
    """gamma[n][j] in natural-log units, without the prior."""
    g = np.asarray(cfg.target)
    a = BRANCH_SYMBOLS
    d0 = g[0] * a[:, 0] + g[1] * a[:, 1] + g[2] * a[:, 2]
    d1 = g[0] * a[:, 1] + g[1] * a[:, 2] + g[2] * a[:, 3]
    d2 = g[0] * a[:, 2] + g[1] * a[:, 3] + g[2] * a[:, 4]
    count = len(y)
    y1 = np.concatenate([[0.0], y[:-1]])
    y2 = np.concatenate([[0.0, 0.0], y[:-2]])
    if cfg.predictor is None:
        p1 = np.zeros(8)
        p2 = np.zeros(8)
        sigma = np.full(8, cfg.sigma)
    else:
        p1, p2, sigma = (np.asarray(v, dtype=np.float64) for v in cfg.predictor)
    p = PATTERN
    error = (y[:, None] - d0[None, :]) - p1[p][None, :] * (y1[:, None] - d1[None, :]) \
        - p2[p][None, :] * (y2[:, None] - d2[None, :])
    variance = sigma[p] ** 2
    gamma = error ** 2 / (2.0 * variance[None, :]) + np.log(sigma[p] / sigma.min())[None, :]
    gamma[:2] = 0.0
    return gamma


def soft_detect(y, prior, cfg):
    """Extrinsic LLRs of a fragment, positive favours 1, natural-log units."""
    count = len(y)
    gamma = branch_metrics(y, prior, cfg)
    cost = np.zeros((count, 32))
    odd = (BRANCHES % 2 == 1)
    cost[:, ~odd] = np.maximum(prior, 0.0)[:, None]
    cost[:, odd] = np.maximum(-prior, 0.0)[:, None]
    gamma = gamma + cost

    windows = (count + WINDOW - 1) // WINDOW
    pad = WINDOW
    total = windows * WINDOW + 2 * pad
    padded = np.zeros((total, 32))
    padded[pad:pad + count] = gamma

    starts = np.arange(windows) * WINDOW + pad
    # Forward: from zero before baud 32k-32, keep alpha before each window baud
    alpha = np.zeros((windows, 16))
    alpha_store = np.zeros((WINDOW, windows, 16))
    for i in range(2 * WINDOW):
        position = starts - WINDOW + i
        if i >= WINDOW:
            alpha_store[i - WINDOW] = alpha
        candidates = alpha[:, FROM_STATE] + padded[position]
        alpha = np.minimum(candidates[:, :16], candidates[:, 16:])
    # Backward: from zero after baud 32k+63 down to the window
    beta = np.zeros((windows, 16))
    llr = np.zeros((WINDOW, windows))
    beta_store = np.zeros((WINDOW, windows, 16))
    for i in range(2 * WINDOW - 1, -1, -1):
        position = starts + i
        if i < WINDOW:
            beta_store[i] = beta
        candidates = padded[position] + beta[:, TO_STATE]
        beta = np.minimum(candidates[:, 0::2], candidates[:, 1::2])
    for i in range(WINDOW):
        position = starts + i
        t = alpha_store[i][:, FROM_STATE] + padded[position] + beta_store[i][:, TO_STATE]
        llr[i] = t[:, ~odd].min(axis=1) - t[:, odd].min(axis=1)
    llr = llr.T.reshape(-1)[:count]
    return llr - prior


# -----------------------------------------------------------------------------
# Codeword positions
# -----------------------------------------------------------------------------
def data_positions(align, count):
    """Fragment baud of each codeword bit of an unsplit sector."""
    q = np.arange(CW_BITS)
    offset = np.where(q < SM2_GAP, q, q + MARK_BITS)
    positions = align + offset
    return positions, positions < count


# -----------------------------------------------------------------------------
# Sector
# -----------------------------------------------------------------------------
def decode_fragment(y, align, lba, cfg):
    """Global iterations of the soft detector and decoder on one fragment."""
    positions, inside = data_positions(align, len(y))
    result = dict(ok=False, iterations=0, unsat=-1, info=None, llr=None)
    prior = np.zeros(len(y))
    for iteration in range(1, max(cfg.budget, 1) + 1):
        detected = soft_detect(y, prior, cfg)
        channel = np.zeros(CW_BITS)
        channel[inside] = detected[positions[inside]]
        if iteration == 1:
            result["llr"] = channel
        decoded = ldpc_decode(channel, lba, cfg.iters)
        result.update(iterations=iteration, unsat=decoded["unsat"], info=decoded["info"])
        if decoded["ok"]:
            result["ok"] = bool(decoded["crc_ok"])
            break
        if iteration >= max(cfg.budget, 1):
            break
        extrinsic = decoded["app"] - channel
        prior = np.zeros(len(y))
        prior[positions[inside]] = extrinsic[inside]
    return result


def read_sector(adc, lba, cfg, warm=None):
    """Read one sector. Its warm value starts the command's next sector."""
    chain = read_fragment(adc, cfg, warm)
    if chain["align"] is None:
        return dict(ok=False, sync=False, iterations=0, unsat=-1, info=None, llr=None,
                    chain=chain, warm=None)
    result = decode_fragment(chain["y"], chain["align"], lba, cfg)
    result.update(sync=True, chain=chain, warm=chain["integ"])
    return result


def read_command(sectors, cfg):
    """Read the sectors of one command in order, each warm from the one before."""
    warm = None
    for sector in sectors:
        result = read_sector(sector["adc"], sector["lba"], cfg, warm)
        warm = result["warm"]
        yield result
