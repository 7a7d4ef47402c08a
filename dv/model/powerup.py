from dataclasses import dataclass

from .lane import LanePlan
from .program import MARCH_CM
from .run import RunResult, RunSettings, run_plans
from .schedule import run_end, schedule, weight_return

FULL_ROWS = 0x3FFF
BOUND_FACTOR = 1.10
FAULT_CAUSE_POWERUP = 1


def powerup_macros(table, ctrls):
    """Macros flagged powerup of the given controllers, in index order."""
    return [macro.index for macro in table if macro.powerup and macro.ctrl in ctrls]


def powerup_ctrls(table, due):
    """Controllers that a power-up run includes: due and holding at least one powerup macro."""
    return sorted({macro.ctrl for macro in table if macro.powerup and macro.ctrl in due})


def powerup_settings(table, due, budget):
    """Fixed settings of a power-up run: March C-, solid, row-fast up, full range."""
    return RunSettings(
        algo=0,
        bg=0,
        col_fast=False,
        either_down=False,
        row_first=0,
        row_last=FULL_ROWS,
        budget=budget,
        select=frozenset(powerup_macros(table, due)),
    )


def march_plan(macro):
    return LanePlan(macro, MARCH_CM, 0, 0, False, False, 0, FULL_ROWS)


def march_time(macro, link_stages):
    """Run cycles from a macro's start to the return of its weight under March C-."""
    start = 0
    return weight_return(march_plan(macro).finish(start), link_stages) - start


def lower_bound(table, macros, budget, link_stages=1):
    """The larger of the longest single test and the budget-weighted total, in run cycles."""
    times = {index: march_time(table[index], link_stages) for index in macros}
    if not times:
        return 0
    longest = max(times.values())
    if budget == 0:
        return longest
    weighted = sum(times[index] * min(table[index].weight, budget) for index in macros)
    return max(longest, weighted / budget)


def strict_length(table, macros, budget, link_stages=1, strict=True):
    """Run cycles of a March C- run over macros under the strict or first-fit rule."""
    plans = {index: march_plan(table[index]) for index in macros}
    return run_end(schedule(plans, budget, link_stages, strict=strict))


@dataclass(frozen=True)
class FaultRecord:
    cause: int
    macro: int
    elem: int
    where: int

    def info_word(self):
        return 1 | (self.cause << 1) | (self.macro << 4) | (self.elem << 12)


@dataclass
class PowerupResult:
    run: RunResult
    ctrls: tuple
    bound: float

    @property
    def run_cycles(self):
        return self.run.run_cycles

    def safety_error_bits(self):
        return sum(1 << ctrl for ctrl in self.ctrls if self.run.logs[ctrl])

    def done_bits(self):
        return sum(1 << ctrl for ctrl in self.ctrls)

    def pass_bits(self):
        return sum(1 << ctrl for ctrl in self.ctrls if not self.run.logs[ctrl])

    def fault_records(self):
        """First fault of every controller that logged one: its first log entry."""
        records = {}
        for ctrl in self.ctrls:
            log = self.run.logs[ctrl]
            if log:
                first = log[0]
                records[ctrl] = FaultRecord(FAULT_CAUSE_POWERUP, first.macro, first.elem, first.addr)
        return records


def run_powerup(table, due, budget, link_stages=1, setups=None, clk_offset=0):
    """Predict the power-up run that starts with the controllers of due due."""
    settings = powerup_settings(table, due, budget)
    setups = setups or {}
    selected = sorted(settings.select)
    plans = {index: march_plan(table[index]) for index in selected}
    lanes = schedule(plans, budget, link_stages, strict=True)

    result = run_plans(table, settings, link_stages, plans, lanes, setups, clk_offset)
    ctrls = tuple(powerup_ctrls(table, due))
    return PowerupResult(result, ctrls, lower_bound(table, selected, budget, link_stages))

