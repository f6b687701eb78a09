"""One frame through the whole engine, from cell words to the output record."""

from dataclasses import dataclass, field

import numpy as np

from . import bitdi, ldpc
from .channel import unpack_cells
from .demap import CLASS_ROTATED, demap

ERR_NONE = 0
ERR_TABLE = 1
ERR_CELL_READ = 2
ERR_CELL_COUNT = 3
ERR_CODE_INVALID = 4

LANE_MEM = bitdi.LANE_MEM
LANE_SAT = bitdi.LANE_SAT

RECORD_BYTES = 8192
STATUS_BYTES = 16
BEAT_BYTES = 16


@dataclass
class Frame:
    stream: int
    index: int
    code: object
    tables: object
    cells: np.ndarray
    noise_scale: int
    modcod: int = 0
    lane: int = LANE_MEM
    cap: int = 50
    budget: int = None
    bypass: bool = False
    error: int = ERR_NONE
    # SHORT of the header the descriptor names, when that header is invalid
    header_short: bool = None

    @property
    def is_short(self):
        return self.code.is_short if self.header_short is None else self.header_short


@dataclass
class Outcome:
    llr: np.ndarray = None
    hard: np.ndarray = None
    iterations: int = 0
    stop: int = ldpc.STOP_NONE
    corrections: int = 0
    bch_fail: bool = False
    payload: np.ndarray = field(default_factory=lambda: np.zeros(0, dtype=np.uint8))
    error: int = ERR_NONE


def pair_rotated(i, q, csi):
    """Q pairing of the memory lane: cell c takes I and weight of received
    cell c and Q and weight of received cell c + 1, the last cell those of
    cell 0. Returns (I, Q, csi, csi_q) as the demapper takes them."""
    return np.asarray(i), np.roll(np.asarray(q), -1), np.asarray(csi), np.roll(np.asarray(csi), -1)


def demapper_cells(frame):
    """(I, Q, csi, csi_q) of each cell beat that reaches the demapper."""
    i, q, csi = unpack_cells(frame.cells)
    if frame.tables.cls == CLASS_ROTATED and frame.lane == LANE_MEM:
        return pair_rotated(i, q, csi)
    return i, q, csi, csi


def channel_llrs(frame):
    """Demapper and bit deinterleaver: channel LLRs in quasi-cyclic order."""
    code, ts = frame.code, frame.tables
    # the table check comes first, so a refused set is never demapped
    bitdi.check_served(ts, code.n, code.k, frame.lane)
    i, q, csi, csi_q = demapper_cells(frame)
    llrs = demap(ts, i, q, csi, frame.noise_scale, csi_q)
    return bitdi.deinterleave(ts, code.n, code.k, llrs, frame.lane)


def run(frame, bch=None, plans=None):
    """The engine's result for one admitted frame."""
    code = frame.code
    if frame.error != ERR_NONE:
        return Outcome(error=frame.error)
    if len(frame.cells) != code.n // frame.tables.bits:
        return Outcome(error=ERR_CELL_COUNT)
    try:
        llr = channel_llrs(frame)
    except bitdi.TableError:
        return Outcome(error=ERR_TABLE)
    if code.fault:
        # a descriptor fault is found in the first pass, so no iteration completes
        return Outcome(error=ERR_TABLE)
    if frame.bypass:
        hard = (llr < 0).astype(np.uint8)
        return Outcome(llr=llr, hard=hard, payload=hard.copy())
    result = ldpc.decode(code, llr[None, :], frame.cap, None if frame.budget is None else frame.budget, plans=plans)
    hard = result.hard[0]
    if bch is None:
        from .encode import bch_for

        bch = bch_for(code)
    fixed = bch.decode(hard[: code.n_bch])
    return Outcome(
        llr=llr,
        hard=hard,
        iterations=int(result.iterations[0]),
        stop=int(result.stop[0]),
        corrections=fixed.corrections,
        bch_fail=fixed.fail,
        payload=fixed.bits[: code.k_bch].copy(),
    )


def status_words(frame, outcome):
    payload_bits = 0 if outcome.error else len(outcome.payload)
    stop = ldpc.STOP_NONE if (outcome.error or frame.bypass) else outcome.stop
    iterations = 0 if (outcome.error or frame.bypass) else outcome.iterations
    corrections = 0 if (outcome.error or frame.bypass) else outcome.corrections
    fail = 0 if (outcome.error or frame.bypass) else int(outcome.bch_fail)
    word0 = (
        (frame.index & 0xFFFF)
        | ((frame.stream & 7) << 16)
        | (int(frame.is_short) << 19)
        | ((frame.modcod & 0x7F) << 20)
        | (int(frame.bypass) << 27)
        | ((frame.lane & 1) << 28)
    )
    word1 = (iterations & 0xFF) | ((stop & 3) << 8) | ((corrections & 0xF) << 10) | (fail << 14) | ((outcome.error & 0xF) << 16)
    word2 = payload_bits & 0x1FFFF
    return [word0, word1, word2, 0]


def payload_words(bits):
    """Payload bits packed as written: bit j is bit 7 - (j mod 8) of byte j div 8,
    padded with zeros to the end of its 16-byte beat, as little-endian words."""
    bits = np.asarray(bits, dtype=np.uint8)
    if not len(bits):
        return []
    data = np.packbits(bits)
    total = STATUS_BYTES + len(data)
    padded = -(-total // BEAT_BYTES) * BEAT_BYTES - STATUS_BYTES
    data = np.concatenate((data, np.zeros(padded - len(data), dtype=np.uint8)))
    return data.view("<u4").astype(np.int64).tolist()


def record_words(frame, outcome):
    """Status and payload of the record as 32-bit words, up to its last written beat."""
    payload = [] if outcome.error else payload_words(outcome.payload)
    return status_words(frame, outcome) + payload


COUNTER_NAMES = ("FRAMES_OUT", "ITERATIONS", "NONCONVERGED", "BCH_CORRECTED", "BCH_FAILED", "FRAME_ERRORS")


def counter_steps(words):
    """What one record adds to its stream's counters, from its status words.

    Only frames that the decoder ran to a stop (STOP 0, 1 or 2) add to
    ITERATIONS, and only those stopped at the cap or the budget to
    NONCONVERGED. Bypass and error records carry STOP 3 and add to neither."""
    status = words[1]
    stop = (status >> 8) & 3
    decoded = stop != ldpc.STOP_NONE
    failed = (status >> 14) & 1
    return {
        "FRAMES_OUT": 1,
        "ITERATIONS": status & 0xFF if decoded else 0,
        "NONCONVERGED": int(stop in (ldpc.STOP_CAP, ldpc.STOP_BUDGET)),
        "BCH_CORRECTED": 0 if failed else (status >> 10) & 0xF,
        "BCH_FAILED": failed,
        "FRAME_ERRORS": int(((status >> 16) & 0xF) != ERR_NONE),
    }


def stream_counters(records):
    """Counter totals of a stream over its records' status words."""
    totals = dict.fromkeys(COUNTER_NAMES, 0)
    for words in records:
        for name, step in counter_steps(words).items():
            totals[name] += step
    return totals
