from .faults import PORT_KINDS, Fault, FaultKind

PORT_READ_DISTURB = FaultKind.PORT_READ_DISTURB
PORT_WRITE_DISTURB = FaultKind.PORT_WRITE_DISTURB
COUPLING_KINDS = (FaultKind.CFIN_RISE, FaultKind.CFIN_FALL, FaultKind.CFID_RISE, FaultKind.CFID_FALL)
DECODER_KINDS = (FaultKind.AD_ALIAS, FaultKind.AD_MULTI)
SINGLE_PORT_KINDS = tuple(FaultKind(kind) for kind in range(1, 12))

__all__ = [
    "COUPLING_KINDS",
    "DECODER_KINDS",
    "PORT_KINDS",
    "PORT_READ_DISTURB",
    "PORT_WRITE_DISTURB",
    "SINGLE_PORT_KINDS",
    "inside_indices",
    "pair_fault",
    "spread_indices",
    "up_order",
    "wrap_indices",
]


def up_order(macro, settings):
    """(row, col, addr) of a model MacroConfig in the up order of the run's settings."""
    return macro.order(settings.row_first, settings.row_last, settings.col_fast)


def wrap_indices(positions, col_fast):
    """Indices i of the up order where position i + 1 starts a new column select (row-fast)
    or a new row (column-fast)."""
    field = 0 if col_fast else 1
    return [i for i in range(len(positions) - 1) if positions[i][field] != positions[i + 1][field]]


def inside_indices(positions, col_fast):
    wraps = set(wrap_indices(positions, col_fast))
    return [i for i in range(len(positions) - 1) if i not in wraps]


def pair_fault(rng, kind, macro, positions, index, backwards=None, value=None):
    """A fault on the neighbours i and i + 1 of the up order. The aggressor is position i
    (sensitized by the ascending elements) or, backwards, position i + 1 (the descending
    ones)."""
    if backwards is None:
        backwards = rng.random() < 0.5
    aggressor, victim = positions[index], positions[index + 1]
    if backwards:
        aggressor, victim = victim, aggressor
    return Fault(
        kind,
        aggressor[2],
        rng.randrange(macro.width),
        victim[2],
        rng.randrange(macro.width),
        rng.randint(0, 1) if value is None else value,
    )


def spread_indices(rng, candidates, count, gap=3):
    """Up to count indices of candidates at least gap apart, so that pairs share no position."""
    chosen = []
    for index in rng.sample(candidates, len(candidates)):
        if all(abs(index - other) >= gap for other in chosen):
            chosen.append(index)
        if len(chosen) == count:
            break
    return sorted(chosen)
