import math

# TOWER GRID
N_LANES = 36
N_ROWS = 64
N_PHI = 72
N_TOWERS = N_ROWS * N_PHI
N_FWD_ROWS = 4                              # forward rows on each side
ROW_CENTRAL_FIRST = N_FWD_ROWS              # 4
ROW_CENTRAL_LAST = N_ROWS - N_FWD_ROWS - 1  # 59
N_CENTRAL_ROWS = ROW_CENTRAL_LAST - ROW_CENTRAL_FIRST + 1
ROW_LAST = N_ROWS - 1

# ROW POSITIONS
# Centre of every row in units of 0.087 from the lower outer edge, minus one
# half. Central rows are one unit wide and the forward rows 3, 5, 7 and 9 units
# going outwards.
ETA_STEP = 0.087
ETA_POS_OFFSET = 51.5
FWD_LOW_POS = (4, 12, 18, 22)
FWD_HIGH_POS = (81, 85, 91, 99)
CENTRAL_POS_OFFSET = 20
ETA_POS = list(FWD_LOW_POS) + [r + CENTRAL_POS_OFFSET for r in range(ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST + 1)] \
    + list(FWD_HIGH_POS)
DETA_MAX = ETA_POS[-1] - ETA_POS[0]         # 95
DETA_W = 7

# Version 1.1 had the central rows alone, row k being row k + 4 now.
V11_ROW_SHIFT = ROW_CENTRAL_FIRST


def eta_position(row):
    return ETA_POS[row]


def row_eta(row):
    """Eta of the centre of a row, in float64."""
    return ETA_STEP * (ETA_POS[row] - ETA_POS_OFFSET)


def is_forward(row):
    return row < ROW_CENTRAL_FIRST or row > ROW_CENTRAL_LAST


def central_rows(n_rows=N_ROWS):
    """Rows that may seed an e/gamma or tau candidate in an array of n_rows rows.

    An array of another row count (the central rows of version 1.1) has no
    forward rows.
    """
    if n_rows != N_ROWS:
        return list(range(n_rows))
    return list(range(ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST + 1))


assert len(ETA_POS) == N_ROWS and DETA_MAX == 95 and math.ceil(math.log2(DETA_MAX + 1)) == DETA_W
