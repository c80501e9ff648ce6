import sys
from pathlib import Path

_MODEL = Path(__file__).resolve().parents[3] / "model"
if str(_MODEL) not in sys.path:
    sys.path.insert(0, str(_MODEL))


def long_run():
    """True in the long suite (plusarg +vy_long) or with VY_LONG=1."""
    import os

    import cocotb
    return bool(getattr(cocotb, "plusargs", {}).get("vy_long")) or os.environ.get("VY_LONG") == "1"
