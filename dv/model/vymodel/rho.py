ROW_FIRST = 4
ROW_LAST = 59
TOWERS_PER_LANE = 2
LANE_TOWERS = TOWERS_PER_LANE * (ROW_LAST - ROW_FIRST + 1)  # 112
N_LANES = 36
VERDICT_GOOD = 0
CAP_MAX = 15
FRAC_W = 12
RECIP_SHIFT = 24
AREA_FRAC_W = 6
ET_FULL = 1023


def tower_e(word):
    """ET of a raw tower word as the estimator counts it."""
    word = int(word) & 0xFFFF
    if bin(word).count("1") & 1:
        return 0
    if (word >> 14) & 1:
        return ET_FULL
    return word & 0x3FF


def rho_recip(good):
    if good == 0:
        return 0
    divisor = LANE_TOWERS * good
    return -(-(1 << (FRAC_W + RECIP_SHIFT)) // divisor)


def rho_sum(rows, verdicts, cap):
    total = 0
    for r in range(ROW_FIRST, ROW_LAST + 1):
        for phi, word in enumerate(rows[r]):
            if verdicts[phi // 2] != VERDICT_GOOD:
                continue
            e = tower_e(word)
            if e <= cap:
                total += e
    return total


def rho_estimate(rows, verdicts, cap):
    """(RHO_SUM, RHO in 4.12, G) of one event from its 64 raw rows of 72 words."""
    good = sum(1 for v in verdicts if v == VERDICT_GOOD)
    total = rho_sum(rows, verdicts, cap)
    rho = (total * rho_recip(good)) >> RECIP_SHIFT
    return total, rho, good


def rho_term(rho, area):
    """floor(RHO * AREA) for RHO in 4.12 and AREA in 10.6."""
    return (rho * area) >> (FRAC_W + AREA_FRAC_W)
