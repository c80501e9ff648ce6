from dataclasses import dataclass, field


@dataclass
class Candidate:      # one jet candidate before calibration
    row: int; phi: int; et: int; sat: bool


@dataclass
class EventFront:     # what the front half yields per event
    bcid: int; event_num: int
    quality_flags: int   # 16 bits as in the spec's quality word
    quality_lanes: int   # 36 bits
    zs_count: int
    candidates: list = field(default_factory=list)   # list[Candidate], row-major order
    cond: object = None   # conditioned towers (towers.CondEvent) for the e/gamma and tau candidates
    rho: int = 0          # RHO of the event, 4.12
    good: int = 0         # G, good lanes in RHO
    raw: object = None    # raw tower words (64, 72) as released
    verdicts: list = None
