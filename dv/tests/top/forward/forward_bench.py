import math

import numpy as np

import vytb  # noqa: F401
import vytb.top as top
from vymodel import frames, mass
from vymodel.geometry import N_PHI, N_ROWS, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST, is_forward
from vymodel.record import JET_WORD0, PAIR_WORD0
from vymodel.settings import Settings
from vymodel.sort import Jet
from vytb.clock import cycle
from vytb.scenario import BCID0, Scenario

FORWARD_ROWS = list(range(ROW_CENTRAL_FIRST)) + list(range(ROW_CENTRAL_LAST + 1, N_ROWS))
ACCURACY = 2.0 ** -11
ORBIT = 3564


# TOWERS
class Towers:
    """ET and flag arrays of one event, turned into raw words with good parity."""

    def __init__(self, noise=0, rng=None):
        self.et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
        if noise:
            self.et += rng.integers(0, noise + 1, size=self.et.shape)
        self.sat = np.zeros(self.et.shape, dtype=np.int64)
        self.had = np.zeros(self.et.shape, dtype=np.int64)
        self.fine = np.zeros(self.et.shape, dtype=np.int64)
        self.bad_parity = np.zeros(self.et.shape, dtype=bool)

    def put(self, row, phi, et, sat=False, had=None):
        self.et[row, phi % N_PHI] = et
        if sat:
            self.sat[row, phi % N_PHI] = 1
        if had is not None:
            self.had[row, phi % N_PHI] = had
        return self

    def blob(self, row, phi, peak, width=1.2, reach=4):
        """A jet-like peak whose centre is the unique largest tower; phi wraps, rows stop at the edges."""
        for dr in range(-reach, reach + 1):
            if not 0 <= row + dr < N_ROWS:
                continue
            for dp in range(-reach, reach + 1):
                value = int(peak * math.exp(-(dr * dr + dp * dp) / (2 * width * width)))
                if dr or dp:
                    value = min(value, peak - 1)
                self.et[row + dr, (phi + dp) % N_PHI] += value
        return self

    def words(self):
        et = np.minimum(self.et, frames.ET_MASK)
        words = et | (self.had << 10) | (self.fine << 13) | (self.sat << 14)
        words = frames.fix_parity(words).astype(np.int64)
        words ^= np.where(self.bad_parity, frames.PARITY_BIT, 0)
        return words.astype(np.uint16)


def forward_random_towers(rng, n_jets=None, forward_share=0.6, noise=6, sat_rate=0.0, parity_rate=0.0):
    """Noise and Gaussian jets, most of them centred in or next to the forward rows."""
    t = Towers(noise, rng)
    for _ in range(int(rng.integers(3, 12)) if n_jets is None else n_jets):
        if rng.random() < forward_share:
            row = int(rng.choice(FORWARD_ROWS + [4, 5, 58, 59]))
        else:
            row = int(rng.integers(0, N_ROWS))
        phi = int(rng.integers(0, N_PHI))
        peak = int(rng.integers(30, 1024))
        width = float(rng.uniform(0.7, 2.5))
        for dr in range(-5, 6):
            if 0 <= row + dr < N_ROWS:
                for dp in range(-5, 6):
                    t.et[row + dr, (phi + dp) % N_PHI] += int(peak * np.exp(-(dr * dr + dp * dp) / (2 * width ** 2)))
    t.et = np.minimum(t.et, frames.ET_MASK)
    t.had = rng.integers(0, 8, size=t.et.shape)
    t.fine = rng.integers(0, 2, size=t.et.shape)
    t.sat = (rng.random(t.et.shape) < sat_rate).astype(np.int64)
    t.bad_parity = rng.random(t.et.shape) < parity_rate
    return t.words()


# RUNS
def sender_index(bcid, bcid0=BCID0):
    return ((bcid - bcid0) % ORBIT) // 9


def by_sender(result):
    """Expected events of a run keyed by their sender event index. The events that run on
    without frames after the stimulus, until RUN is cleared, are left out."""
    out = {sender_index(exp.bcid): exp for exp in result.expected}
    return {k: exp for k, exp in out.items() if k < result.n_sent}


def sent(result):
    """Expected events that carry sent frames, in order."""
    return [exp for _, exp in sorted(by_sender(result).items())]


def patterns_decided(result, n_patterns):
    """Expected events per stimulus pattern, events cycling through n_patterns patterns."""
    out = {}
    for k, exp in by_sender(result).items():
        out.setdefault(k % n_patterns, []).append(exp)
    return out


class Sessions:
    """Several runs in one test, each from reset with its own settings."""

    def __init__(self, dut, backpressure=0.0, budget=200000):
        self.sc = Scenario(dut, backpressure=backpressure, budget=budget)
        self.started = False

    async def run(self, settings, towers_of, n_events, lane_frame=None, run_phase=40, setup=None, **check):
        sc = self.sc
        if self.started:
            sc.tb.clear()
            sc.n_sent = 0
        self.started = True
        await sc.start(settings)
        if setup is not None:
            await setup(sc.tb)
            # table writes take longer than the margin that start() leaves before the first frame
            sc.base = cycle() + 30
        sc.send(n_events, lane_frame or (lambda k, lane: top.LaneFrame()), towers_of=towers_of)
        await sc.run_at(0, run_phase)
        result = await sc.finish(**check)
        result.n_sent = sc.n_sent
        return result


def require(condition, text):
    """A check that the stimulus did what the test meant it to do."""
    assert condition, f"stimulus check: {text}"


# RECORD FIELDS
def record_jets(words):
    return [Jet.from_word((words[JET_WORD0 + k // 2] >> (32 * (k % 2))) & 0xFFFFFFFF) for k in range(12)]


def record_pairs(words):
    """(dEta, code) of the 66 pairs of a record."""
    out = []
    for p in range(66):
        half = (words[PAIR_WORD0 + p // 2] >> (32 * (p % 2))) & 0xFFFFFFFF
        out.append(((half >> 24) & 0x7F, half & 0xFFFFFF))
    return out


def records_by_bcid(bench):
    return {(words[0] >> 44) & 0xFFF: words for _, words in bench.records if words}


class Accuracy:
    """m2 codes of the records against float64 at the row centres."""

    def __init__(self, log, threshold):
        self.log = log
        self.threshold = threshold
        self.pairs = 0
        self.forward_pairs = 0
        self.worst = 0.0
        self.worst_case = None
        self.errors = []
        self.detas = set()

    def record(self, words):
        listed = record_jets(words)
        for p, (deta, code) in enumerate(record_pairs(words)):
            i, j = mass.PAIRS[p]
            a, b = listed[i], listed[j]
            if not (a.valid and b.valid) or a.sat or b.sat or code < self.threshold:
                continue
            dphi = mass.delta_phi(a.phi, b.phi)
            ref = mass.m2_float_rows(a.et, b.et, a.row, b.row, dphi)
            err = abs(mass.decode(code) - ref) / ref
            self.pairs += 1
            self.forward_pairs += int(is_forward(a.row) or is_forward(b.row))
            self.detas.add(deta)
            if err > self.worst:
                self.worst, self.worst_case = err, (a.et, b.et, a.row, b.row, dphi, code)
            if err > ACCURACY:
                self.errors.append(f"pair ET {a.et},{b.et} rows {a.row},{b.row} dPhi {dphi}: code {code:#08x} "
                                   f"is {err:.3e} from float64 {ref:.6e}")

    def report(self):
        self.log.info(f"m2 accuracy: {self.pairs} valid unsaturated pairs at or above code {self.threshold:#08x}, "
                      f"{self.forward_pairs} with a forward jet, dEta values {min(self.detas, default=None)} to "
                      f"{max(self.detas, default=None)} ({len(self.detas)} distinct)")
        self.log.info(f"worst relative error {self.worst:.3e} ({self.worst / ACCURACY:.3f} of 2^-11) at "
                      f"ET, ET, row, row, dPhi, code = {self.worst_case}")


def always_settings():
    """Settings with an item that fires on every event and buckets that always allow it."""
    s = Settings.default()
    s.seed_threshold = 10
    s.item[0].use_veto = 1
    for bucket in s.bucket:
        bucket.credit = 30000
        bucket.depth = 60000
    return s
