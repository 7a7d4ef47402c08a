import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
REPO = DV.parent
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))


@pytest.fixture(scope="session")
def small_table():
    from model import Table

    return Table.load(REPO / "dv" / "tables" / "small.json")


@pytest.fixture(scope="session")
def full_table():
    from model import Table

    return Table.load(REPO / "rtl" / "cfg" / "full.json")
