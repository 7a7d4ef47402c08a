import logging
import os
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from .clocks import CLK_PERIOD_PS, TCK_PERIOD_PS, start_clocks
from .faults import FaultPort, fill_words
from .functional import FuncDriver
from .fuse import FusePort
from .log import LogDrain
from .regs import Reg, RegStatus
from .resets import Resets
from .scoreboard import Scoreboard
from .table import load_table
from .tap import Tap
from .watchdog import Watchdog

CTRL_MAX = 8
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
        self.num_ctrls = self.table.num_ctrls
        self.all_ctrls = (1 << self.num_ctrls) - 1
        if seed is None:
            seed = int(os.environ.get("COCOTB_RANDOM_SEED", 1))
        self.seed = seed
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
        self.fuse = FusePort(dut)
        self.func = FuncDriver(dut, self.table)
        self.scoreboard = Scoreboard()
        self.done_events = []
        self.programs = {}
        self.faulty = set()
        self.settings_written = {}
        self._fills = {}

    # bring-up
    async def start(self):
        width = len(self.dut.func_ce)
        if width != len(self.table):
            raise RuntimeError(f"testbench has {width} macros, table {self.table.name} has {len(self.table)}")
        width = len(self.dut.func_rst_n)
        if width != self.num_ctrls:
            raise RuntimeError(
                f"testbench has {width} controllers, table {self.table.name} has {self.num_ctrls}"
            )
        self.log.info(
            "table %s, LINK_STAGES %d, LOG_DEPTH %d, seed %d", self.table.name, self.link_stages, self.log_depth,
            self.seed,
        )
        self.dut.tb_check_en.value = 0
        self.resets.hold_all()
        await start_clocks(self.dut, self.tck_period_ps)
        await self.resets.release_all()
        await FallingEdge(self.dut.clk)
        self.dut.tb_check_en.value = 1
        cocotb.start_soon(self._watch_done())
        await self.clear_all_faults()
        await self.reset_tap()
        self.log.info("out of reset at clk cycle %d", self.cycle())

    async def reset_tap(self):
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
        """Writes the run settings, skipping registers known to hold the value already. Any
        reset of the system side must call forget_settings."""
        words = {
            Reg.RUN_CFG: settings.run_cfg(),
            Reg.RUN_RANGE: settings.run_range(),
            Reg.BUDGET: settings.budget,
        }
        for index, word in enumerate(settings.run_sel()):
            words[Reg.RUN_SEL0 + 4 * index] = word
        for address, word in words.items():
            if self.settings_written.get(address) != word:
                await self.reg.write(address, word)
                self.settings_written[address] = word

    def forget_settings(self):
        self.settings_written = {}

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

    def fill_seed(self, macro):
        return random.Random(f"contents {self.seed} {macro}").getrandbits(64)

    def start_contents(self, settings, initial=None):
        """Words of each selected macro at START: its seeded fill, under the words of initial
        that are not None."""
        contents = {}
        for macro in sorted(m for m in settings.select if m < len(self.table)):
            if macro not in self._fills:
                entry = self.table[macro]
                self._fills[macro] = fill_words(self.fill_seed(macro), entry["depth"], entry["width"])
            words = list(self._fills[macro])
            for address, word in enumerate((initial or {}).get(macro) or []):
                if word is not None:
                    words[address] = word
            contents[macro] = words
        return contents

    async def prepare(self, settings, faults=None, initial=None):
        """Fault tables, memory contents and run settings for the next START. Every selected
        macro starts from the same seeded contents in every run, which the model is given."""
        await self.set_faults(faults or {})
        for macro in sorted(settings.select):
            await self.faults.fill_seeded(macro, self.fill_seed(macro))
        for macro, words in (initial or {}).items():
            for address, word in enumerate(words):
                if word is not None:
                    await self.faults.poke(macro, address, word)
        await self.configure(settings)

    async def start_run(self, expect=RegStatus.READY):
        await self.reg.write(Reg.RUN_CTRL, 1, expect=expect)
        return self.cycle()

    async def wait_done(self, ctrl_mask=0xFF, max_cycles=None):
        ctrl_mask &= self.all_ctrls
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
        # words beyond the table hold absent macros only and are read by test_tap_regs
        words = (len(self.table) + 31) // 32
        seen["macro_done"] = [await self.reg.read(Reg.MACRO_DONE0 + 4 * i) for i in range(words)] + [0] * (4 - words)
        seen["macro_fail"] = [await self.reg.read(Reg.MACRO_FAIL0 + 4 * i) for i in range(words)] + [0] * (4 - words)
        seen["run_cycles"] = await self.reg.read(Reg.RUN_CYCLES)
        seen["run_status"] = await self.reg.read(Reg.RUN_STATUS)
        seen["ctrl_done"] = int(self.dut.ctrl_done.value)
        seen["ctrl_pass"] = int(self.dut.ctrl_pass.value)
        return seen

    def check_status(self, seen, result):
        status = seen["run_status"]
        if status is None:
            self.scoreboard.error("RUN_STATUS: unknown")
            return
        self.scoreboard.check_equal("RUN_STATUS.ACTIVE", status & 1, 0)
        self.scoreboard.check_equal("RUN_STATUS.STOPPED", (status >> 1) & 1, 0)
        self.scoreboard.check_equal("RUN_STATUS.ABORTED", (status >> 2) & 1, 0)
        self.scoreboard.check_equal("RUN_STATUS.CTRL_DONE", (status >> 8) & 0xFF, result.ctrl_done_bits())
        self.scoreboard.check_equal("RUN_STATUS.CTRL_PASS", (status >> 16) & 0xFF, result.ctrl_pass_bits())
        self.scoreboard.check_equal("RUN_STATUS.CTRL_BUSY", (status >> 24) & 0xFF, 0)

    @property
    def mtable(self):
        from .predict import model_table

        if not hasattr(self, "_mtable"):
            self._mtable = model_table(self.table)
        return self._mtable

    def addresses(self, macro, row_first=0, row_last=0x3FFF):
        """Logical addresses of a macro inside a run range, in row-fast up order."""
        return [address for _, _, address in self.mtable[macro].order(row_first, row_last, False)]

    async def clear_all_faults(self):
        """Empties the fault tables that earlier tests of this simulation programmed."""
        from .faults import PROGRAMMED

        for macro in sorted(PROGRAMMED):
            await self.faults.clear(macro)
        self.faulty = set()

    def predict(self, settings, faults=None, initial=None, clk_offset=0):
        from .predict import predict

        initial = self.start_contents(settings, initial)
        return predict(self.table, settings, self.link_stages, faults, initial, clk_offset)

    async def run_and_check(self, settings, faults=None, method="tdr", max_cycles=None, initial=None):
        """One complete run compared with the model: logs entry by entry, MACRO_DONE,
        MACRO_FAIL, ctrl_done, ctrl_pass, RUN_STATUS and RUN_CYCLES."""
        faults = faults or {}
        result = self.predict(settings, faults, initial)
        await self.prepare(settings, faults, initial)
        start = await self.start_run()
        self.log.info("START accepted by clk cycle %d, %d run cycles predicted", start, result.run_cycles)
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

    async def run_with_drain(self, settings, faults=None, gap_cycles=(200, 3000), burst=(1, 3),
                             max_cycles=None):
        """Runs while draining the logs at random times, a few entries at a time, through the
        LOG TDR and the LOG_HEAD registers in turn; returns the prediction, what was seen and
        how often RUN_STATUS.STOPPED was seen set."""
        faults = faults or {}
        result = self.predict(settings, faults)
        await self.prepare(settings, faults)
        ctrls = sorted({self.table[m]["ctrl"] for m in settings.select})
        logs = {ctrl: [] for ctrl in ctrls}
        stopped_seen = 0
        start = await self.start_run()
        while True:
            value = self.dut.ctrl_done.value
            if value.is_resolvable and int(value) == self.all_ctrls:
                break
            if max_cycles is not None and self.cycle() - start > max_cycles:
                raise TimeoutError(f"run not done {max_cycles} clk after START")
            await self.clk_cycles(self.rng.randint(*gap_cycles))
            snapshot = await self.reg.status_tdr()
            stopped_seen += snapshot.stopped
            ctrl = self.rng.choice(ctrls)
            count = self.rng.randint(*burst)
            if self.rng.random() < 0.5:
                logs[ctrl] += await self.drain.drain_tdr(ctrl, limit=count)
            else:
                logs[ctrl] += await self.drain.drain_regs(ctrl, limit=count)
        for ctrl in ctrls:
            logs[ctrl] += await self.drain.drain_tdr(ctrl)
        seen = await self.read_results()
        seen["logs"] = logs
        self.scoreboard.compare_result(result, seen)
        self.check_status(seen, result)
        return result, seen, stopped_seen

    def finish(self):
        self.watchdog.stop()
        self.scoreboard.finish()
