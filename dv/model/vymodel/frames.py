import zlib

import numpy as np

from vymodel.geometry import N_LANES, N_PHI, N_ROWS

# FRAME
FRAME_WORDS = N_ROWS + 2           # header, one word per row, CRC trailer
TRAILER_WORD = FRAME_WORDS - 1     # 65
CRC_BYTES = 4 * TRAILER_WORD       # 260
HEADER_MARKER = 0xF7
ORBIT_DEFAULT = 3564
BCID_STEP = 9

# TOWER WORD
ET_MASK = 0x3FF
ET_FULL = 1023
SAT_BIT = 1 << 14
PARITY_BIT = 1 << 15


def parity16(word):
    return bin(word & 0xFFFF).count("1") & 1


def make_tower(et, had_frac=0, fine_grain=0, sat=False, bad_parity=False):
    """Tower word with even parity over all 16 bits, or odd when bad_parity."""
    word = (et & ET_MASK) | ((had_frac & 7) << 10) | ((fine_grain & 1) << 13)
    if sat:
        word |= SAT_BIT
    if parity16(word) ^ bool(bad_parity):
        word |= PARITY_BIT
    return word


def tower_et(word):
    return word & ET_MASK


def tower_sat(word):
    return bool(word & SAT_BIT)


def tower_parity_ok(word):
    return parity16(word) == 0


def fix_parity(words):
    """Set the parity bit of every tower of an array so that each has even parity."""
    words = np.asarray(words, dtype=np.uint32) & 0x7FFF
    ones = np.zeros_like(words)
    for bit in range(15):
        ones ^= (words >> bit) & 1
    return (words | (ones << 15)).astype(np.uint16)


def parity_bad_array(words):
    words = np.asarray(words, dtype=np.uint32)
    ones = np.zeros_like(words)
    for bit in range(16):
        ones ^= (words >> bit) & 1
    return ones.astype(bool)


# HEADER
def make_header(bcid, slot, lane, marker=HEADER_MARKER, reserved=0):
    return ((marker & 0xFF) << 24) | ((reserved & 3) << 22) | ((lane & 0x3F) << 16) \
        | ((slot & 0xF) << 12) | (bcid & 0xFFF)


def header_fields(word):
    return {
        "bcid": word & 0xFFF,
        "slot": (word >> 12) & 0xF,
        "lane": (word >> 16) & 0x3F,
        "reserved": (word >> 22) & 3,
        "marker": (word >> 24) & 0xFF,
    }


def frame_crc(words):
    """zlib CRC-32 of words 0 to 64, each little-endian."""
    data = b"".join((w & 0xFFFFFFFF).to_bytes(4, "little") for w in words)
    return zlib.crc32(data) & 0xFFFFFFFF


def row_words(towers, lane):
    """The 64 row words of a lane from a (64, 72) array of tower words."""
    towers = np.asarray(towers)
    low = towers[:, 2 * lane].astype(np.uint32)
    high = towers[:, 2 * lane + 1].astype(np.uint32)
    return [int(w) for w in (low | (high << 16))]


def make_frame(towers, lane, bcid, slot):
    """Words 0 to 65 of a lane's frame, CRC in the trailer."""
    words = [make_header(bcid, slot, lane)] + row_words(towers, lane)
    return words + [frame_crc(words)]


def towers_from_frames(frames):
    """Inverse of make_frame over all lanes: (64, 72) tower words."""
    towers = np.zeros((N_ROWS, N_PHI), dtype=np.uint16)
    for lane, words in enumerate(frames):
        for row in range(N_ROWS):
            towers[row, 2 * lane] = words[1 + row] & 0xFFFF
            towers[row, 2 * lane + 1] = (words[1 + row] >> 16) & 0xFFFF
    return towers


def bcid_add(bcid, step, orbit=ORBIT_DEFAULT):
    return (bcid + step) % orbit


# RANDOM EVENTS
def random_towers(rng, occupancy=1.0, et_max=ET_MASK, sat_rate=0.0, parity_rate=0.0,
                  et_1023_rate=0.0):
    """Random tower words over the whole detector, with valid parity unless asked."""
    et = rng.integers(0, et_max + 1, size=(N_ROWS, N_PHI))
    et = np.where(rng.random((N_ROWS, N_PHI)) < occupancy, et, 0)
    et = np.where(rng.random((N_ROWS, N_PHI)) < et_1023_rate, ET_FULL, et)
    had = rng.integers(0, 8, size=(N_ROWS, N_PHI))
    fine = rng.integers(0, 2, size=(N_ROWS, N_PHI))
    sat = rng.random((N_ROWS, N_PHI)) < sat_rate
    words = et | (had << 10) | (fine << 13) | (sat.astype(np.int64) << 14)
    words = fix_parity(words)
    flip = rng.random((N_ROWS, N_PHI)) < parity_rate
    return (words ^ np.where(flip, PARITY_BIT, 0)).astype(np.uint16)
