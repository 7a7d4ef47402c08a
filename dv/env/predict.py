import sys

from .pkg import REPO

_DV = str(REPO / "dv")
if _DV not in sys.path:
    sys.path.insert(0, _DV)

import model  # noqa: E402

from .faults import Fault  # noqa: E402


def model_table(table):
    return model.Table.load(table.path) if hasattr(table, "path") else model.Table.from_entries(table.macros, table.name)


def model_faults(faults):
    return tuple(
        model.Fault(
            kind=int(f.kind), addr_a=f.addr_a, bit_a=f.bit_a, addr_v=f.addr_v, bit_v=f.bit_v,
            value=f.value, cycles=f.cycles,
        )
        if isinstance(f, Fault)
        else f
        for f in faults
    )


def predict(table, settings, link_stages=1, faults=None, initial=None, clk_offset=0):
    """Model prediction of one unaborted run; faults and initial are dicts by macro."""
    faults = faults or {}
    initial = initial or {}
    setups = {}
    for index in set(faults) | set(initial):
        setups[index] = model.MacroSetup(
            faults=model_faults(faults.get(index, ())), initial=initial.get(index)
        )
    return model.run(model_table(table), settings, link_stages=link_stages, setups=setups, clk_offset=clk_offset)
