from dataclasses import dataclass, field

from .lane import ECC_RAW, LanePlan
from .log import LogEntry
from .memory import MacroMemory
from .program import ALGO_MARCH_CM_2P, ALGO_PROG, MARCH_CM, has_concurrent_reads, program_for
from .schedule import run_end, schedule
from .table import CTRL_MAX, MACRO_MAX

ROW_MASK = 0x3FFF


@dataclass(frozen=True)
class RunSettings:
    algo: int = 0
    bg: int = 0
    walk_passes: int = 0
    col_fast: bool = False
    either_down: bool = False
    row_first: int = 0
    row_last: int = ROW_MASK
    budget: int = 0xFFFF
    select: frozenset = frozenset()
    programs: object = None
    ecc: int = ECC_RAW

    @classmethod
    def from_registers(cls, run_cfg=0, run_range=0x3FFF_0000, budget=0xFFFF, run_sel=(0, 0, 0, 0), programs=None):
        select = frozenset(
            32 * word_index + bit
            for word_index, word in enumerate(run_sel)
            for bit in range(32)
            if (word >> bit) & 1
        )
        return cls(
            algo=run_cfg & 3,
            bg=(run_cfg >> 2) & 7,
            walk_passes=(run_cfg >> 5) & 0xFF,
            col_fast=bool((run_cfg >> 13) & 1),
            either_down=bool((run_cfg >> 14) & 1),
            row_first=run_range & ROW_MASK,
            row_last=(run_range >> 16) & ROW_MASK,
            budget=budget & 0xFFFF,
            select=select,
            programs=programs,
            ecc=(run_cfg >> 15) & 3,
        )

    def run_cfg(self):
        return (
            self.algo
            | (self.bg << 2)
            | ((self.walk_passes & 0xFF) << 5)
            | (int(self.col_fast) << 13)
            | (int(self.either_down) << 14)
            | ((self.ecc & 3) << 15)
        )

    def run_range(self):
        return (self.row_first & ROW_MASK) | ((self.row_last & ROW_MASK) << 16)

    def run_sel(self):
        words = [0, 0, 0, 0]
        for index in self.select:
            words[index // 32] |= 1 << (index % 32)
        return words

    def check(self):
        if self.bg in (6, 7):
            raise ValueError(f"BG {self.bg} is refused (BAD_VALUE)")
        if self.row_first > self.row_last:
            raise ValueError("START with ROW_FIRST above ROW_LAST is refused (BAD_VALUE)")
        if not 0 <= self.budget <= 0xFFFF:
            raise ValueError("BUDGET is 16 bits")
        if not 0 <= self.walk_passes <= 0xFF:
            raise ValueError("WALK_PASSES is 8 bits")
        if not 0 <= self.ecc <= 3:
            raise ValueError("ECC is 2 bits")

    def program(self, ctrl):
        if self.algo != ALGO_PROG or self.programs is None:
            return program_for(self.algo)
        words = self.programs.get(ctrl) if isinstance(self.programs, dict) else self.programs
        return program_for(self.algo, words)

    def concurrent(self, ctrl):
        """The controller runs a program with concurrent reads, which charges weight_concurrent."""
        if self.algo == ALGO_MARCH_CM_2P:
            return True
        return self.algo == ALGO_PROG and has_concurrent_reads(self.program(ctrl))


@dataclass
class MacroSetup:
    faults: tuple = ()
    initial: object = None
    repair: object = None
    initial_write_clk: int = 0


@dataclass
class RunResult:
    settings: RunSettings
    link_stages: int
    logs: dict
    lanes: dict
    plans: dict
    memories: dict
    run_cycles: int
    macro_done: frozenset
    macro_fail: frozenset
    ctrl_done: tuple
    ctrl_pass: tuple
    ctrl_done_cycle: dict
    clk_limit: object = None
    fails: dict = field(default_factory=dict)
    not_analysed: frozenset = frozenset()

    def entries(self):
        return [entry for ctrl in range(CTRL_MAX) for entry in self.logs[ctrl]]

    def macro_done_words(self):
        return _words(self.macro_done)

    def macro_fail_words(self):
        return _words(self.macro_fail)

    def ctrl_pass_bits(self):
        return sum(int(p) << c for c, p in enumerate(self.ctrl_pass))

    def ctrl_done_bits(self):
        return sum(int(d) << c for c, d in enumerate(self.ctrl_done))


def _words(indices):
    words = [0, 0, 0, 0]
    for index in indices:
        words[index // 32] |= 1 << (index % 32)
    return words


def run(table, settings, link_stages=1, setups=None, clk_offset=0):
    """Predict one unaborted run.

    clk_offset is the clk cycle of run cycle 0 on the time base of each setup's
    initial_write_clk, and is used only by retention faults.
    """
    settings.check()
    if not 0 <= link_stages <= 3:
        raise ValueError("LINK_STAGES is 0 to 3")
    setups = setups or {}
    selected = sorted(index for index in settings.select if 0 <= index < min(len(table), MACRO_MAX))

    plans = {}
    for index in selected:
        macro = table[index]
        plans[index] = LanePlan(
            macro,
            settings.program(macro.ctrl),
            settings.bg,
            settings.walk_passes,
            settings.col_fast,
            settings.either_down,
            settings.row_first,
            settings.row_last,
            charge_concurrent=settings.concurrent(macro.ctrl),
            ecc_mode=settings.ecc,
        )
    lanes = schedule(plans, settings.budget, link_stages)
    return run_plans(table, settings, link_stages, plans, lanes, setups, clk_offset, _clk_limit(table, plans))


def run_plans(table, settings, link_stages, plans, lanes, setups, clk_offset, clk_limit=None):
    """Run every lane plan on its memory from its scheduled start and gather the result."""
    selected = list(plans)

    memories = {}
    fails = {}
    for index in selected:
        setup = setups.get(index, MacroSetup())
        memory = MacroMemory(
            table[index],
            faults=setup.faults,
            initial=setup.initial,
            repair=setup.repair,
            initial_write_clk=setup.initial_write_clk,
        )
        fails[index] = plans[index].run(memory, lanes[index].start, clk_offset)
        memories[index] = memory
    logs, macro_fail, ctrl_pass = gather(table, settings, fails)

    ctrl_done_cycle = {}
    for ctrl in range(table.num_ctrls):
        own = [index for index in selected if table[index].ctrl == ctrl]
        ctrl_done_cycle[ctrl] = max((lanes[index].weight_return for index in own), default=None)

    return RunResult(
        settings=settings,
        link_stages=link_stages,
        logs=logs,
        lanes=lanes,
        plans=plans,
        memories=memories,
        run_cycles=run_end(lanes),
        macro_done=frozenset(selected),
        macro_fail=macro_fail,
        ctrl_done=(True,) * table.num_ctrls,
        ctrl_pass=ctrl_pass,
        ctrl_done_cycle=ctrl_done_cycle,
        clk_limit=clk_limit,
        fails=fails,
        not_analysed=frozenset(index for index in selected if plans[index].coded),
    )


def log_entry(index, fail, bg):
    return LogEntry(
        macro=index,
        stamp=fail.stamp,
        addr=fail.addr,
        row=fail.row,
        col=fail.col,
        elem=fail.elem,
        op=fail.op,
        bg=bg,
        walk=fail.walk,
        fail_bits=fail.fail_bits,
        concurrent=fail.concurrent,
        syndrome=fail.syndrome,
        ecc_class=fail.ecc_class,
        info=fail.info,
    )


def gather(table, settings, fails):
    """Logs in (stamp, macro) order, MACRO_FAIL and ctrl_pass from the fails of every
    selected macro. An info entry is logged but is no fail."""
    logs = {ctrl: [] for ctrl in range(CTRL_MAX)}
    for index, macro_fails in fails.items():
        for fail in macro_fails:
            logs[table[index].ctrl].append(log_entry(index, fail, settings.bg))
    for entries in logs.values():
        entries.sort(key=lambda entry: (entry.stamp, entry.macro))

    macro_fail = frozenset(index for index, macro_fails in fails.items() if any(not f.info for f in macro_fails))
    ctrl_pass = tuple(
        not any(index in macro_fail for index in fails if table[index].ctrl == ctrl) for ctrl in range(table.num_ctrls)
    )
    return logs, macro_fail, ctrl_pass


def _clk_limit(table, plans):
    """Run start to ctrl_done in clk cycles, given only for one March C- macro at RL 2."""
    if len(plans) != 1:
        return None
    (index, plan), = plans.items()
    if plan.program != MARCH_CM or plan.passes != 1 or table[index].read_latency != 2:
        return None
    return 10 * plan.words + 32
