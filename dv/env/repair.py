import cocotb
from cocotb.triggers import FallingEdge, First, ReadOnly, Timer, ValueChange

from .predict import model, model_faults
from .regs import Reg, RegStatus
from .resets import set_func_rst

from model import fuse as fuse_model  # noqa: E402  (dv/ is on the path once predict is imported)
from model.run import gather  # noqa: E402

ROW_W = 14
BIT_IDX_W = 8
SPARE_MAX = 2
CTRL_MAX = 8
SPARE_FAULT_W = 26

FUSE_LOAD = 1
FUSE_SOFT_REPAIR = 2
FUSE_PROGRAM = 3
FUSE_VERIFY = 4

ERR_RUN_ACTIVE = 1 << 3
ERR_BAD_VALUE = 1 << 5
ERR_FUSE_BUSY = 1 << 6


def _field(value, index, width):
    """Field index of a packed bus, or None when any of its bits is X or Z."""
    text = str(value)
    total = len(text)
    chunk = text[total - (index + 1) * width : total - index * width]
    if not chunk or any(c not in "01" for c in chunk):
        return None
    return int(chunk, 2)


def pack_spare_stuck(entries):
    """The SRAM model's spare_faults vector for up to four model.repair.SpareStuck entries."""
    if len(entries) > 4:
        raise ValueError("the SRAM model holds four spare faults")
    packed = 0
    for index, entry in enumerate(entries):
        word = (1 << 25) | (int(entry.column) << 24) | ((entry.slot & 1) << 23)
        word |= (entry.addr & 0x3FFF) << 9 | (entry.bit & 0xFF) << 1 | (entry.value & 1)
        packed |= word << (SPARE_FAULT_W * index)
    return packed


def popcount(value):
    return bin(value).count("1")


class RepairStatus:
    """REPAIR_STATUS, REPAIR_ROWS and REPAIR_COLS of one macro."""

    def __init__(self, status, rows, cols):
        self.word = status
        self.done = status & 1
        self.repairable = (status >> 1) & 1
        self.row_new = (status >> 2) & 3
        self.col_new = (status >> 4) & 3
        self.row_en = (status >> 6) & 3
        self.col_en = (status >> 8) & 3
        self.loaded = (status >> 10) & 1
        self.not_analysed = (status >> 11) & 1
        self.spare_rows = (status >> 12) & 3
        self.spare_cols = (status >> 14) & 3
        self.row_addr = (rows & 0x3FFF, (rows >> 16) & 0x3FFF)
        self.col_addr = (cols & 0xFF, (cols >> 16) & 0xFF)

    def alloc(self, macro):
        return model.SpareState.from_pins(
            macro.spare_rows, macro.spare_cols, self.row_en, self.row_addr, self.col_en, self.col_addr
        )

    def __repr__(self):
        return (
            f"RepairStatus(done={self.done} repairable={self.repairable} row_new={self.row_new:02b} "
            f"col_new={self.col_new:02b} row_en={self.row_en:02b} col_en={self.col_en:02b} "
            f"rows={self.row_addr} cols={self.col_addr} loaded={self.loaded} not_analysed={self.not_analysed})"
        )


class FuseStatus:
    def __init__(self, status, count):
        self.status = status
        self.count = count
        self.busy = status & 1
        self.loaded = (status >> 1) & 1
        self.marker = (status >> 2) & 1
        self.parity_err = (status >> 3) & 1
        self.conflict = (status >> 4) & 1
        self.verify_err = (status >> 5) & 1
        self.programmed = count & 0xFF
        self.conflicts = (count >> 8) & 0xFF
        self.mismatches = (count >> 16) & 0xFF
        self.parity_errors = (count >> 24) & 0xFF

    def __repr__(self):
        return (
            f"FuseStatus(busy={self.busy} loaded={self.loaded} marker={self.marker} parity_err={self.parity_err} "
            f"conflict={self.conflict} verify_err={self.verify_err} programmed={self.programmed} "
            f"conflicts={self.conflicts} mismatches={self.mismatches} parity_errors={self.parity_errors})"
        )


class RepairBench:
    """Repair outputs, analyzer results and fuse commands of one Bench, with the model's
    expectation of the repair outputs of every macro with spares."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.mtable = bench.mtable
        self.spared = [m.index for m in self.mtable if m.spare_rows or m.spare_cols]
        # expected repair outputs, as the model follows them
        self.outputs = fuse_model.blank_states(self.mtable)
        # expected analyzer results of the last run of each macro
        self.results = {}
        self.spare_stuck = {}
        # a polling scan started right after GO mostly captures BUSY, and costs a whole scan
        bench.reg.settle = 8

    # repair outputs on the macro pins

    def pins(self, macro):
        dut = self.dut
        config = self.mtable[macro]
        row_en = _field(dut.mem_spare_row_en.value, macro, SPARE_MAX)
        col_en = _field(dut.mem_spare_col_en.value, macro, SPARE_MAX)
        if row_en is None or col_en is None:
            return None
        row_addr = [_field(dut.mem_spare_row_addr.value, macro * SPARE_MAX + k, ROW_W) for k in range(SPARE_MAX)]
        col_addr = [_field(dut.mem_spare_col_addr.value, macro * SPARE_MAX + k, BIT_IDX_W) for k in range(SPARE_MAX)]
        if config.spare_rows == 0 and config.spare_cols == 0:
            return (row_en, col_en, *row_addr, *col_addr)
        return model.SpareState.from_pins(
            config.spare_rows, config.spare_cols, row_en, [a or 0 for a in row_addr], col_en,
            [a or 0 for a in col_addr],
        )

    def pins_all(self):
        return {macro: self.pins(macro) for macro in range(len(self.mtable))}

    def check_pins(self, what, expected=None):
        """Repair outputs of every macro against the expectation; macros without spares
        keep every output at 0."""
        expected = expected or self.outputs
        score = self.bench.scoreboard
        for macro in range(len(self.mtable)):
            seen = self.pins(macro)
            if macro in self.spared:
                score.check_equal(f"{what}: repair outputs of macro {macro}", seen, expected[macro].normal())
            else:
                score.check_equal(f"{what}: repair outputs of macro {macro} (no spares)", seen, (0,) * 6)

    # spare storage faults of the SRAM models

    async def set_spare_stuck(self, macro, entries):
        """Up to four stuck cells of spare storage (model.repair.SpareStuck)."""
        packed = pack_spare_stuck(entries)
        await FallingEdge(self.dut.clk)
        self.dut.g_macro[macro].u_sram.spare_faults.value = packed
        self.spare_stuck[macro] = tuple(entries)

    async def clear_spare_stuck(self):
        for macro in sorted(m for m, entries in self.spare_stuck.items() if entries):
            await self.set_spare_stuck(macro, [])

    async def drain(self, ctrl, busy_limit=64):
        """Pops every entry of one log through the LOG TDR. The controller is selected by a
        scan of its own only when the last scan selected another, to save a scan per call."""
        drain = self.bench.drain
        if drain.selected != ctrl:
            await drain.tdr_scan(ctrl, pop=False)
            drain.selected = ctrl
            await self.bench.tap.idle(8)
        entries = []
        busy = 0
        while True:
            status, valid, entry = await drain.tdr_scan(ctrl, pop=True)
            if status == RegStatus.BUSY:
                busy += 1
                if busy > busy_limit:
                    raise RuntimeError(f"LOG TDR of controller {ctrl} BUSY {busy} scans in a row")
                continue
            busy = 0
            if not valid:
                return entries
            if self.mtable[entry.macro].ctrl != ctrl:
                raise RuntimeError(f"LOG TDR of controller {ctrl} gave an entry of macro {entry.macro}")
            entries.append(entry)
            await self.bench.tap.idle(8)

    # registers

    async def repair_status(self, macro, full=False):
        """The repair registers of one macro; the spare addresses are read only where a
        spare of that kind is enabled, unless full is set."""
        reg = self.bench.reg
        config = self.mtable[macro]
        await reg.write(Reg.REPAIR_SEL, macro)
        status = await reg.read(Reg.REPAIR_STATUS)
        rows = cols = 0
        if full or (config.spare_rows and (status >> 6) & 3):
            rows = await reg.read(Reg.REPAIR_ROWS)
        if full or (config.spare_cols and (status >> 8) & 3):
            cols = await reg.read(Reg.REPAIR_COLS)
        return RepairStatus(status, rows, cols)

    async def unrepairable(self):
        words = (len(self.mtable) + 31) // 32
        return [await self.bench.reg.read(Reg.UNREPAIRABLE0 + 4 * i) for i in range(words)]

    async def fuse_status(self):
        status = await self.bench.reg.read(Reg.FUSE_STATUS)
        count = await self.bench.reg.read(Reg.FUSE_COUNT)
        return FuseStatus(status, count)

    async def wait_fuse_idle(self, max_polls=400):
        for _ in range(max_polls):
            status = await self.bench.reg.read(Reg.FUSE_STATUS)
            if not status & 1:
                return status
        raise TimeoutError(f"FUSE_STATUS.BUSY still set after {max_polls} reads")

    async def fuse_command(self, command, expect=RegStatus.READY, wait=True):
        await self.bench.reg.write(Reg.FUSE_CMD, command, expect=expect)
        if wait and expect == RegStatus.READY:
            await self.wait_fuse_idle()

    async def take_err(self):
        value = await self.bench.reg.read(Reg.ERR)
        if value:
            await self.bench.reg.write(Reg.ERR, value)
        return value

    # model of the fuse commands

    def expect_soft_repair(self):
        self.outputs = fuse_model.soft_repair(self.outputs, self.results)

    def expect_load(self, image, read_one=None, macros=None):
        outcome = fuse_model.load(self.mtable, image, read_one, macros)
        self.outputs.update(outcome.states)
        return outcome

    def wanted(self):
        return fuse_model.wanted_states(self.outputs, self.results)

    # resets

    async def power_on(self, cycles=6):
        """rst_n with every func_rst_n asserted and released together."""
        dut = self.dut
        await FallingEdge(dut.clk)
        await Timer(700, unit="ps")
        dut.rst_n.value = 0
        set_func_rst(dut, 0)
        await self.bench.clk_cycles(cycles)
        await FallingEdge(dut.clk)
        await Timer(700, unit="ps")
        dut.rst_n.value = 1
        set_func_rst(dut, 0xFF)
        self.bench.forget_settings()
        self.results = {}

    async def restore_blank(self):
        """Blank eFuse, power-on reset and load, so that no spare is in use."""
        await self.bench.fuse.clear()
        await self.power_on()
        await self.wait_loaded()
        self.outputs = fuse_model.blank_states(self.mtable)

    async def wait_loaded(self, macros=None, max_cycles=20000):
        """Waits until func_stall of the given macros (every macro with spares by default) is low."""
        macros = self.spared if macros is None else macros
        for waited in range(max_cycles):
            stall = self.dut.func_stall.value
            if all(_field(stall, m, 1) == 0 for m in macros):
                return waited
            await FallingEdge(self.dut.clk)
        self.bench.scoreboard.error(f"func_stall of {macros} still high {max_cycles} cycles after the reset")
        return None

    # runs

    def predict(self, settings, faults=None, start=None):
        """The model's run over the repair outputs in start (the expected outputs by default),
        with the stuck spare cells, and the analyzer verdict of every selected macro."""
        bench = self.bench
        start = dict(self.outputs if start is None else start)
        faults = faults or {}
        contents = bench.start_contents(settings)
        setups = {
            index: model.MacroSetup(faults=model_faults(faults.get(index, ())), initial=contents[index])
            for index in contents
        }
        result = model.run(self.mtable, settings, link_stages=bench.link_stages, setups=setups)

        redo = [index for index in sorted(result.plans) if index in start]
        for index in redo:
            memory = model.repair.spare_memory(
                self.mtable[index], start[index], model_faults(faults.get(index, ())), initial=contents[index],
                spare_stuck=self.spare_stuck.get(index, ()),
            )
            result.fails[index] = result.plans[index].run(memory, result.lanes[index].start)
            result.memories[index] = memory
        if redo:
            _rebuild_logs(self.mtable, result)

        verdicts = {}
        for index in sorted(result.plans):
            config = self.mtable[index]
            state = start.get(index) or model.SpareState.blank(config.spare_rows, config.spare_cols)
            verdicts[index] = model.verdict(config, result.fails[index], state, settings.ecc)
        return result, verdicts, start

    async def run(self, settings, faults=None, max_cycles=None):
        """One run compared with the model. Only the logs that the model fills are drained,
        and those that would overflow are drained while the run goes on, so that it stops
        and resumes. Returns the prediction, the verdicts, the start state and how often
        RUN_STATUS.STOPPED was seen."""
        bench = self.bench
        faults = faults or {}
        self.check_pins("before START")
        result, verdicts, start = self.predict(settings, faults)
        await bench.prepare(settings, faults)
        ctrls = sorted(ctrl for ctrl, entries in result.logs.items() if entries)
        heavy = [ctrl for ctrl in ctrls if len(result.logs[ctrl]) > bench.log_depth]
        logs = {ctrl: [] for ctrl in ctrls}
        if max_cycles is None:
            max_cycles = 4 * result.run_cycles + 4000 * sum(len(result.logs[c]) for c in ctrls) + 20000
        begin = await bench.start_run()
        stopped_seen = 0
        while True:
            value = self.dut.ctrl_done.value
            if value.is_resolvable and int(value) == bench.all_ctrls:
                break
            if bench.cycle() - begin > max_cycles:
                raise TimeoutError(f"run not done {max_cycles} clk after START, ctrl_done {value}")
            if heavy:
                stopped_seen += (await bench.reg.status_tdr()).stopped
                for ctrl in heavy:
                    logs[ctrl] += await self.drain(ctrl)
            else:
                await bench.clk_cycles(128)
        for ctrl in ctrls:
            logs[ctrl] += await self.drain(ctrl)
        seen = await bench.read_results()
        seen["logs"] = logs
        bench.scoreboard.compare_result(result, seen)
        bench.check_status(seen, result)
        self.check_pins("after the run")
        bench.log.info(
            "run of %s: %d log entries, RUN_CYCLES %d (model %d), STOPPED seen %d times, %d clk",
            sorted(settings.select), sum(len(v) for v in logs.values()), seen["run_cycles"],
            result.run_cycles, stopped_seen, bench.cycle() - begin,
        )
        return result, verdicts, start, stopped_seen

    def _check_not_analysed(self, name, config, seen, before):
        """An ECC entry tested through the code: done, not repairable, no new spare, the
        spares in use at START kept, and soft repair leaves its outputs as they are."""
        score = self.bench.scoreboard
        before = before or model.SpareState.blank(config.spare_rows, config.spare_cols)
        score.check_equal(f"{name} REPAIR_STATUS.DONE", seen.done, 1)
        score.check_equal(f"{name} REPAIR_STATUS.REPAIRABLE (not analysed)", seen.repairable, 0)
        score.check_equal(f"{name} new spares (not analysed)", (seen.row_new, seen.col_new), (0, 0))
        score.check_equal(f"{name} spare rows field", seen.spare_rows, config.spare_rows)
        score.check_equal(f"{name} spare columns field", seen.spare_cols, config.spare_cols)
        if config.spare_rows or config.spare_cols:
            score.check_equal(f"{name} ROW_EN (not analysed)", seen.row_en, before.row_en)
            score.check_equal(f"{name} COL_EN (not analysed)", seen.col_en, before.col_en)
            score.check_equal(f"{name} spares in use at START kept", seen.alloc(config), before.normal())
            self.results[config.index] = fuse_model.AnalyzerResult(bool(seen.done), False, before)

    async def check_analyzer(self, result, verdicts, start):
        """Verdict, coverage and count of new spares of every selected macro, against the
        model's exhaustive search. Records the results for the fuse commands."""
        score = self.bench.scoreboard
        unrepairable = 0
        for index in sorted(verdicts):
            config = self.mtable[index]
            plan = verdicts[index]
            fails = result.fails[index]
            seen = await self.repair_status(index)
            name = f"macro {index} ({config.spare_rows}/{config.spare_cols})"
            self.bench.log.info("%s: %d fails, model %s, seen %s", name, len(fails), plan, seen)
            if config.ecc or not plan.analysed or result.settings.ecc:
                score.check_equal(f"{name} REPAIR_STATUS.NOT_ANALYSED", seen.not_analysed, int(not plan.analysed))
            if not plan.analysed:
                self._check_not_analysed(name, config, seen, start.get(index))
                continue
            score.check_equal(f"{name} REPAIR_STATUS.DONE", seen.done, 1)
            score.check_equal(f"{name} REPAIR_STATUS.REPAIRABLE", seen.repairable, int(plan.repairable))
            score.check_equal(f"{name} spare rows field", seen.spare_rows, config.spare_rows)
            score.check_equal(f"{name} spare columns field", seen.spare_cols, config.spare_cols)
            if not plan.repairable:
                unrepairable |= 1 << index
            if index not in start:
                score.check_equal(f"{name} new spares (no spares)", (seen.row_new, seen.col_new), (0, 0))
                continue

            before = start[index]
            alloc = seen.alloc(config)
            free_rows = sum(1 << k for k, (e, _) in enumerate(before.rows) if not e)
            free_cols = sum(1 << k for k, (e, _) in enumerate(before.cols) if not e)
            score.check_equal(f"{name} ROW_NEW only in slots free at START", seen.row_new & ~free_rows, 0)
            score.check_equal(f"{name} COL_NEW only in slots free at START", seen.col_new & ~free_cols, 0)
            score.check_equal(f"{name} ROW_EN", seen.row_en, before.row_en | seen.row_new)
            score.check_equal(f"{name} COL_EN", seen.col_en, before.col_en | seen.col_new)
            kept = model.SpareState(
                tuple(s if s[0] else a for s, a in zip(before.rows, alloc.rows)),
                tuple(s if s[0] else a for s, a in zip(before.cols, alloc.cols)),
            )
            score.check_equal(f"{name} spares in use at START kept", kept.normal(), alloc.normal())
            if plan.repairable:
                missing = model.uncovered_cells(fails, before, alloc)
                score.check_equal(f"{name} failing cells left uncovered", missing[:8], [])
                score.check_equal(
                    f"{name} new spares", popcount(seen.row_new) + popcount(seen.col_new),
                    len(plan.rows) + len(plan.cols),
                )
            else:
                score.check_equal(f"{name} new spares when unrepairable", (seen.row_new, seen.col_new), (0, 0))
            self.results[index] = fuse_model.AnalyzerResult(bool(seen.done), bool(plan.repairable), alloc)

        words = await self.unrepairable()
        selected = sum(1 << i for i in verdicts)
        for word_index, word in enumerate(words):
            mask = (selected >> (32 * word_index)) & 0xFFFF_FFFF
            score.check_equal(
                f"UNREPAIRABLE{word_index} of the selected macros", word & mask,
                (unrepairable >> (32 * word_index)) & 0xFFFF_FFFF,
            )


def _rebuild_logs(mtable, result):
    fails = {index: result.fails[index] for index in sorted(result.plans)}
    result.logs, result.macro_fail, result.ctrl_pass = gather(mtable, result.settings, fails)




class PinMonitor:
    """Records every change of the repair outputs and of func_stall, with its clk cycle."""

    def __init__(self, repair):
        self.repair = repair
        self.bench = repair.bench
        self.dut = repair.dut
        self.changes = {macro: [] for macro in range(len(repair.mtable))}
        self.stall = []
        self.task = None

    def start(self):
        self.last = {macro: self.repair.pins(macro) for macro in self.changes}
        self.stall = [(self.bench.cycle(), str(self.dut.func_stall.value))]
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        signals = (dut.mem_spare_row_en, dut.mem_spare_row_addr, dut.mem_spare_col_en, dut.mem_spare_col_addr,
                   dut.func_stall)
        while True:
            await First(*(ValueChange(signal) for signal in signals))
            await ReadOnly()
            cycle = self.bench.cycle()
            for macro in self.changes:
                state = self.repair.pins(macro)
                if state != self.last[macro]:
                    self.changes[macro].append((cycle, state))
                    self.last[macro] = state
            stall = str(dut.func_stall.value)
            if stall != self.stall[-1][1]:
                self.stall.append((cycle, stall))
            await FallingEdge(dut.clk)

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def stall_of(self, macro):
        """(cycle, value) of every change of func_stall[macro] while monitored."""
        result = []
        for cycle, text in self.stall:
            char = text[len(text) - 1 - macro]
            value = int(char) if char in "01" else None
            if not result or result[-1][1] != value:
                result.append((cycle, value))
        return result
