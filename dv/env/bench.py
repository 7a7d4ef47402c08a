import logging
import os
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from .clocks import CLK_PERIOD_PS, TCK_PERIOD_PS, start_clocks
from .faults import FaultPort
from .functional import FuncDriver
from .log import LogDrain
from .regs import Reg, RegStatus
from .resets import Resets
from .scoreboard import Scoreboard
from .table import load_table
from .tap import Tap
from .watchdog import Watchdog

CTRL_NUM = 8
ELEM_COUNT_INDEX = 8


def _param(dut, name, default):
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, TypeError, ValueError):
        return int(os.environ.get(f"GMB_{name}", default))


class Bench:
    def __init__(self, dut, table, seed=None, watchdog_cycles=400_000, tck_period_ps=TCK_PERIOD_PS,
                 tap_pause_rate=0.0):
        self.dut = dut
        self.table = load_table(table)
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.rng = random.Random(self.seed)
        self.log = logging.getLogger("gmb.bench")
        self.log.setLevel(logging.INFO)
        self.tck_period_ps = tck_period_ps
        self.link_stages = _param(dut, "LINK_STAGES", 1)
        self.log_depth = _param(dut, "LOG_DEPTH", 64)
        self.watchdog = Watchdog(dut, watchdog_cycles)
        self.resets = Resets(dut)
        self.tap = Tap(dut, random.Random(self.seed + 1), tap_pause_rate)
        self.reg = Reg(self.tap)
        self.drain = LogDrain(self.reg, self.table)
        self.faults = FaultPort(dut)
        self.func = FuncDriver(dut, self.table)
        self.scoreboard = Scoreboard()
        self.done_events = []
        self.programs = {}
        self.faulty = set()

    # bring-up
    async def start(self):
        width = len(self.dut.func_ce)
        if width != len(self.table):
            raise RuntimeError(f"testbench has {width} macros, table {self.table.name} has {len(self.table)}")
        self.dut.tb_check_en.value = 0
        self.resets.hold_all()
        await start_clocks(self.dut, self.tck_period_ps)
        await self.resets.release_all()
        await FallingEdge(self.dut.clk)
        self.dut.tb_check_en.value = 1
        cocotb.start_soon(self._watch_done())
        await self.tap.reset()

    def cycle(self):
        return int(get_sim_time("ps")) // CLK_PERIOD_PS

    async def _watch_done(self):
        while True:
            await ValueChange(self.dut.ctrl_done)
            value = self.dut.ctrl_done.value
            self.done_events.append((self.cycle(), int(value) if value.is_resolvable else None))

    async def clk_cycles(self, count):
        await Timer(count * CLK_PERIOD_PS, unit="ps")

    # run set-up
    async def configure(self, settings):
        await self.reg.write(Reg.RUN_CFG, settings.run_cfg())
        await self.reg.write(Reg.RUN_RANGE, settings.run_range())
        await self.reg.write(Reg.BUDGET, settings.budget)
        for index, word in enumerate(settings.run_sel()):
            await self.reg.write(Reg.RUN_SEL0 + 4 * index, word)

    async def load_program(self, ctrl, words):
        for index, word in enumerate(words):
            await self.reg.write(Reg.PROG_SEL, index | (ctrl << 4))
            await self.reg.write(Reg.PROG_DATA, word)
        await self.reg.write(Reg.PROG_SEL, ELEM_COUNT_INDEX | (ctrl << 4))
        await self.reg.write(Reg.PROG_DATA, len(words))
        self.programs[ctrl] = list(words)

    async def set_faults(self, faults):
        for macro in sorted(self.faulty - set(faults)):
            await self.faults.clear(macro)
        for macro, entries in faults.items():
            await self.faults.program(macro, entries)
        self.faulty = {m for m, entries in faults.items() if entries}

    async def start_run(self, expect=RegStatus.READY):
        await self.reg.write(Reg.RUN_CTRL, 1, expect=expect)
        return self.cycle()

    async def wait_done(self, ctrl_mask=0xFF, max_cycles=None):
        waited = 0
        step = 64
        while True:
            value = self.dut.ctrl_done.value
            if value.is_resolvable and (int(value) & ctrl_mask) == ctrl_mask:
                return self.cycle()
            if max_cycles is not None and waited > max_cycles:
                raise TimeoutError(f"ctrl_done {value} after {waited} cycles, waiting for {ctrl_mask:#04x}")
            await self.clk_cycles(step)
            waited += step

    async def read_results(self, drain_ctrls=(), method="tdr"):
        seen = {"logs": {}}
        for ctrl in drain_ctrls:
            if method == "tdr":
                seen["logs"][ctrl] = await self.drain.drain_tdr(ctrl)
            else:
                seen["logs"][ctrl] = await self.drain.drain_regs(ctrl)
        seen["macro_done"] = [await self.reg.read(Reg.MACRO_DONE0 + 4 * i) for i in range(4)]
        seen["macro_fail"] = [await self.reg.read(Reg.MACRO_FAIL0 + 4 * i) for i in range(4)]
        seen["run_cycles"] = await self.reg.read(Reg.RUN_CYCLES)
        seen["run_status"] = await self.reg.read(Reg.RUN_STATUS)
        seen["ctrl_done"] = int(self.dut.ctrl_done.value)
        seen["ctrl_pass"] = int(self.dut.ctrl_pass.value)
        return seen

    def check_status(self, seen, result):
        status = seen["run_status"]
        self.scoreboard.check_equal("RUN_STATUS.ACTIVE", status & 1, 0)
        self.scoreboard.check_equal("RUN_STATUS.STOPPED", (status >> 1) & 1, 0)
        self.scoreboard.check_equal("RUN_STATUS.ABORTED", (status >> 2) & 1, 0)
        self.scoreboard.check_equal("RUN_STATUS.CTRL_DONE", (status >> 8) & 0xFF, result.ctrl_done_bits())
        self.scoreboard.check_equal("RUN_STATUS.CTRL_PASS", (status >> 16) & 0xFF, result.ctrl_pass_bits())
        self.scoreboard.check_equal("RUN_STATUS.CTRL_BUSY", (status >> 24) & 0xFF, 0)

    def predict(self, settings, faults=None, initial=None, clk_offset=0):
        from .predict import predict

        return predict(self.table, settings, self.link_stages, faults, initial, clk_offset)

    async def run_and_check(self, settings, faults=None, method="tdr", max_cycles=None, initial=None):
        """One complete run compared with the model: logs entry by entry, MACRO_DONE,
        MACRO_FAIL, ctrl_done, ctrl_pass, RUN_STATUS and RUN_CYCLES."""
        faults = faults or {}
        result = self.predict(settings, faults, initial)
        await self.set_faults(faults)
        for macro, words in (initial or {}).items():
            for address, word in enumerate(words):
                if word is not None:
                    await self.faults.poke(macro, address, word)
        await self.configure(settings)
        start = await self.start_run()
        done = await self.wait_done(max_cycles=max_cycles)
        ctrls = sorted({self.table[m]["ctrl"] for m in settings.select})
        seen = await self.read_results(ctrls, method)
        self.scoreboard.compare_result(result, seen)
        self.check_status(seen, result)
        self.log.info(
            "run of %d macros: %d log entries, RUN_CYCLES %d (model %d), done after ~%d clk",
            len(settings.select), sum(len(v) for v in seen["logs"].values()), seen["run_cycles"],
            result.run_cycles, done - start,
        )
        return result, seen

    def finish(self):
        self.watchdog.stop()
        self.scoreboard.finish()
