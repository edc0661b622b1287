# =============================================================================
# runs.py : bit-true model runs, sector files and model library
# =============================================================================

import ctypes
import os
import subprocess

import numpy as np

import kkp_float as kf

# Frame layout of an unsplit sector
DATA_START = kf.PRE_BITS + kf.MARK_BITS
TARGET_CODES = (32, 40, 12)

# Released sector and the status word's sync-failure flag
RELEASED_BEATS = 512
SYNC_FAIL_FLAG = 4
FORCED_FLAG = 2

# Failure split: bits per segment and the error rate that marks a slip
SLIP_SEGMENT = 2048
SLIP_ERROR_RATE = 0.25


# -----------------------------------------------------------------------------
# Self-test checks
# -----------------------------------------------------------------------------
class Checks:
    def __init__(self):
        self.failures = []

    def __call__(self, name, condition, detail=""):
        print(f"{'ok  ' if condition else 'FAIL'} {name} {detail}".rstrip())
        if not condition:
            self.failures.append(name)

    def verdict(self):
        if self.failures:
            print(f"TEST FAILED ({len(self.failures)} checks)")
            return 1
        print("TEST PASSED")
        return 0


# -----------------------------------------------------------------------------
# Driver runs
# -----------------------------------------------------------------------------
def run_driver(driver, out, snr, seed, count, budget=1, lba=None, np_table=None,
               packed=False, noise=True, loop_gain=kf.Config.loop_gain):
    args = [driver, f"out={out}", f"snr={snr}", f"seed={seed}", f"count={count}",
            f"budget={budget}", f"loop_gain={loop_gain:#x}"]
    if lba is not None:
        args.append(f"lba={lba}")
    if np_table is not None:
        args.append("np=" + ",".join(str(v) for v in np_table))
    if packed:
        args.append("packed=1")
    if not noise:
        args.append("noise=0")
    subprocess.run(args, check=True)
    return read_sectors(out)


def read_sectors(path):
    data = open(path, "rb").read()
    offset = 0

    def take(dtype, count):
        nonlocal offset
        values = np.frombuffer(data, dtype, count, offset)
        offset += values.nbytes
        return values

    count, readers = (int(v) for v in take(np.int32, 2))
    sectors = []
    for _ in range(count):
        word = int(take(np.int64, 1)[0])
        lba = int(take(np.uint32, 1)[0])
        frame = take(np.uint8, int(take(np.int32, 1)[0]))
        samples = int(take(np.int32, 1)[0])
        adc = take(np.int8, samples * readers).reshape(samples, readers)
        packed = int(take(np.int32, 1)[0])
        pk_smp = take(np.int8, packed)
        pk_dec = take(np.uint8, packed)
        beats = take(np.uint64, RELEASED_BEATS)
        sectors.append(dict(word=word, lba=lba, frame=frame, adc=adc, pk_smp=pk_smp,
                            pk_dec=pk_dec, beats=beats))
    return sectors


def status_ok(word):
    return bool((word >> 59) & 1)


def status_iterations(word):
    return (word >> 44) & 0xF


def status_sync_failed(word):
    return bool((word >> (48 + SYNC_FAIL_FLAG)) & 1)


def status_forced(word):
    return bool((word >> (48 + FORCED_FLAG)) & 1)


def released_bits(beats):
    """User bits of a sector's released beats, bit 0 of beat 0 first."""
    words = np.asarray(beats, dtype=np.uint64)
    shifts = np.arange(64, dtype=np.uint64)
    return ((words[:, None] >> shifts[None, :]) & np.uint64(1)).astype(np.uint8).reshape(-1)


def user_truth(frame):
    return (codeword(frame)[:kf.INFO_BITS] ^ kf.code().scramble)[:kf.USER_BITS]


def failure_class(synced, user, truth):
    """sync, slip or decode for a failed sector.

    A timing slip or a wrong alignment leaves about half the bits of every later
    segment wrong, while a detector or decoder failure leaves a few percent.
    """
    if not synced:
        return "sync"
    if user is None:
        return "decode"
    wrong = (np.asarray(user[:kf.USER_BITS]) != truth).reshape(-1, SLIP_SEGMENT)
    return "slip" if wrong.mean(axis=1).max() > SLIP_ERROR_RATE else "decode"


def codeword(frame):
    """Codeword bits of an unsplit sector's frame, SM2 removed."""
    data = frame[DATA_START:]
    return np.concatenate([data[:kf.SM2_GAP],
                           data[kf.SM2_GAP + kf.MARK_BITS:kf.SM2_GAP + kf.MARK_BITS
                                + kf.CW_BITS - kf.SM2_GAP]])


def frame_offset(decisions, frame, search=96, span=4000):
    """Index of frame bit 0 in a decision sequence, by best agreement."""
    best, where = -1.0, 0
    reference = frame[:span]
    for offset in range(search):
        part = decisions[offset:offset + span]
        if len(part) < span:
            break
        agreement = np.mean(part == reference)
        if agreement > best:
            best, where = agreement, offset
    return where, best


# -----------------------------------------------------------------------------
# Model library (soft detector and decoder of the bit-true model)
# -----------------------------------------------------------------------------
class CodeStruct(ctypes.Structure):
    _fields_ = [("shift", ctypes.c_int * (kf.ROWS * kf.COLS)),
                ("layer_start", ctypes.c_int * (kf.ROWS + 1)),
                ("edge_col", ctypes.c_int * 279),
                ("edge_shift", ctypes.c_int * 279)]


class DecResult(ctypes.Structure):
    _fields_ = [("ok", ctypes.c_int),
                ("crc_ok", ctypes.c_int),
                ("unsat", ctypes.c_int),
                ("iters", ctypes.c_int),
                ("info", ctypes.c_uint8 * kf.INFO_BITS),
                ("ext", ctypes.c_int8 * kf.CW_BITS)]


class ModelLib:
    def __init__(self, path):
        self.lib = ctypes.CDLL(os.path.abspath(path))
        self.code = CodeStruct()
        error = ctypes.create_string_buffer(256)
        self.lib.kkp_code_load.restype = ctypes.c_int
        if self.lib.kkp_code_load(ctypes.byref(self.code), error, 256) != 0:
            raise RuntimeError(error.value.decode())
        self.result = DecResult()

    def soft_detect(self, samples, table, target=TARGET_CODES, prior=None):
        """Bit-true soft detector; prior holds the extrinsic codes per baud."""
        count = len(samples)
        y = np.ascontiguousarray(samples, dtype=np.int32)
        era = np.zeros(count, dtype=np.int32)
        tgt = np.array(target, dtype=np.int32)
        entries = np.array(table, dtype=np.uint32)
        llr = np.zeros(count, dtype=np.int32)
        pointer = lambda a, t: a.ctypes.data_as(ctypes.POINTER(t))
        if prior is None:
            prior_pointer = None
        else:
            prior = np.ascontiguousarray(prior, dtype=np.int32)
            prior_pointer = pointer(prior, ctypes.c_int)
        self.lib.rd_sdet_fragment_prior(pointer(y, ctypes.c_int), pointer(era, ctypes.c_int),
                                        prior_pointer, ctypes.c_int(count),
                                        pointer(tgt, ctypes.c_int),
                                        pointer(entries, ctypes.c_uint32),
                                        pointer(llr, ctypes.c_int))
        return llr

    def decode(self, llr, lba, iters):
        values = np.ascontiguousarray(np.clip(llr, -32, 31), dtype=np.int8)
        self.lib.kkp_ldpc_decode(ctypes.byref(self.code),
                                 values.ctypes.data_as(ctypes.POINTER(ctypes.c_int8)),
                                 ctypes.c_uint32(lba), ctypes.c_int(iters),
                                 ctypes.byref(self.result))
        r = self.result
        return dict(ok=bool(r.ok), crc_ok=bool(r.crc_ok), unsat=r.unsat, iters=r.iters,
                    info=np.frombuffer(bytes(r.info), dtype=np.uint8).copy(),
                    ext=np.frombuffer(bytes(r.ext), dtype=np.int8).astype(np.float64))


RESET_TABLE = [0] * 8 + [0x30]


def table_entries(p1, p2, bias, k_shift, r_shift):
    entries = []
    for p in range(8):
        entries.append((int(p1[p]) & 0xFF) | ((int(p2[p]) & 0xFF) << 8)
                       | ((int(bias[p]) & 0xFF) << 16))
    entries.append((k_shift & 7) | ((r_shift & 7) << 4))
    return entries
