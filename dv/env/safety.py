import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from .apb import Apb
from .bench import Bench
from .clocks import CLK_PERIOD_PS, start_clocks
from .faults import PROGRAMMED
from .functional import DATA_W, _bit, _field
from .log import LogEntry
from .pkg import CONST
from .resets import ALL_CTRL, set_func_rst

# every register of the map by name, from gmb_pkg
REG = {
    name[4:]: value
    for name, value in CONST.items()
    if name.startswith("REG_") and name not in ("REG_ADDR_W", "REG_DATA_W", "REG_ID_VALUE")
}

ERR_UNMAPPED = 1 << 0
ERR_READ_ONLY = 1 << 1
ERR_PROG_LOCKED = 1 << 2
ERR_RUN_ACTIVE = 1 << 3
ERR_LOG_EMPTY = 1 << 4
ERR_BAD_VALUE = 1 << 5
ERR_FUSE_BUSY = 1 << 6


class SafetyStatus:
    def __init__(self, word):
        self.word = word
        self.safety_error = word & 0xFF
        self.powerup_done = (word >> 8) & 0xFF
        self.powerup_pass = (word >> 16) & 0xFF
        self.powerup_active = (word >> 24) & 1

    def __repr__(self):
        return (
            f"SafetyStatus(error={self.safety_error:02x} done={self.powerup_done:02x} "
            f"pass={self.powerup_pass:02x} active={self.powerup_active})"
        )


class Granter:
    """Owner side of the window handshake: raises win_gnt[m] a set number of clk cycles
    after win_req[m] rises, or never, and drops it when the request falls or after a set
    number of cycles of its own."""

    def __init__(self, dut, count, delay=1):
        self.dut = dut
        self.count = count
        self.delay = {m: delay for m in range(count)}
        self.drop_after = {}
        self.gnt = 0
        self.requested = {}
        self.granted = {}
        self.events = []
        # called with the macro in the falling edge that raises its grant
        self.on_grant = None
        dut.win_gnt.value = 0
        self.task = cocotb.start_soon(self._run())

    def set_delay(self, macro, delay):
        """delay None means the grant never comes."""
        self.delay[macro] = delay

    async def _run(self):
        # polls every cycle only while a request or a grant is up
        dut = self.dut
        while True:
            if not self.requested and not self.gnt:
                await ValueChange(dut.win_req)
            await FallingEdge(dut.clk)
            cycle = _cycle()
            text = str(dut.win_req.value)
            gnt = self.gnt
            for macro in range(self.count):
                req = text[len(text) - 1 - macro] == "1"
                if req:
                    if macro not in self.requested:
                        self.requested[macro] = cycle
                        self.events.append(("req", macro, cycle))
                    waited = cycle - self.requested[macro]
                    delay = self.delay.get(macro)
                    if delay is not None and waited >= delay and macro not in self.granted:
                        self.granted[macro] = cycle
                        gnt |= 1 << macro
                        self.events.append(("gnt", macro, cycle))
                        if self.on_grant is not None:
                            self.on_grant(macro)
                    drop = self.drop_after.get(macro)
                    if drop is not None and macro in self.granted and cycle - self.granted[macro] >= drop:
                        gnt &= ~(1 << macro)
                else:
                    if macro in self.requested:
                        self.events.append(("release", macro, cycle))
                        del self.requested[macro]
                        self.granted.pop(macro, None)
                    gnt &= ~(1 << macro)
            if gnt != self.gnt:
                self.gnt = gnt
                dut.win_gnt.value = gnt


class SafetyBench(Bench):
    """Bench of gmb_tb_safety: the APB port, the window grants and the safety registers on
    top of everything the production bench does."""

    def __init__(self, dut, table, grant_delay=1, **kwargs):
        super().__init__(dut, table, **kwargs)
        self.apb = Apb(dut, seed=self.seed)
        self.granter = Granter(dut, len(self.table), grant_delay)
        if not hasattr(self, "fuse"):
            for name in ("tb_fuse_fault_we", "tb_fuse_fault_addr", "tb_fuse_fault_no_pgm", "tb_fuse_fault_read_one",
                         "tb_fuse_bd_we", "tb_fuse_bd_clear", "tb_fuse_bd_addr", "tb_fuse_bd_wdata"):
                getattr(dut, name).value = 0
        self.rng_data = random.Random(self.seed + 7)

    async def start(self, release=ALL_CTRL, wait_powerup=True, max_powerup_cycles=400_000):
        """Power-on: rst_n with every func_rst_n, then release rst_n, trst_n and the
        func_rst_n bits of release. The fault tables are emptied while the reset is held, so
        that no power-up run sees a fault of an earlier test."""
        dut = self.dut
        width = len(dut.func_ce)
        if width != len(self.table):
            raise RuntimeError(f"testbench has {width} macros, table {self.table.name} has {len(self.table)}")
        self.log.info("table %s, LINK_STAGES %d, LOG_DEPTH %d, seed %d", self.table.name, self.link_stages,
                      self.log_depth, self.seed)
        dut.tb_check_en.value = 0
        self.resets.hold_all()
        await start_clocks(dut, self.tck_period_ps)
        for macro in sorted(PROGRAMMED):
            await self.faults.clear(macro)
        self.faulty = set()
        await ClockCycles(dut.clk, 4)
        await Timer(400, unit="ps")
        dut.rst_n.value = 1
        set_func_rst(dut, release)
        dut.trst_n.value = 1
        self.reset_end = self.cycle()
        await FallingEdge(dut.clk)
        dut.tb_check_en.value = 1
        cocotb.start_soon(self._watch_done())
        await self.tap.reset()
        self.log.info("out of reset at clk cycle %d", self.reset_end)
        ctrls = self.powerup_ctrls(release)
        if wait_powerup and ctrls:
            await self.wait_powerup(ctrls, max_powerup_cycles)

    async def clk_cycles(self, count):
        if count > 0:
            await super().clk_cycles(count)

    def powerup_ctrls(self, mask):
        return sorted({m["ctrl"] for m in self.table.macros if m.get("powerup", 1) and (mask >> m["ctrl"]) & 1})

    # register access over APB with the result checked

    async def read(self, address, prot=0):
        data, error = await self.apb.read(address, prot)
        if error:
            self.scoreboard.error(f"APB read 0x{address:03x}: PSLVERR")
        return data

    async def write(self, address, data, strb=0xF, prot=0):
        _, error = await self.apb.write(address, data, strb, prot)
        if error:
            self.scoreboard.error(f"APB write 0x{address:03x} = {data:#x}: PSLVERR")

    async def configure_apb(self, settings):
        """Writes the run settings over APB in one burst and notes them, as configure does
        through the TAP."""
        words = {REG["RUN_CFG"]: settings.run_cfg(), REG["RUN_RANGE"]: settings.run_range(),
                 REG["BUDGET"]: settings.budget}
        for index, word in enumerate(settings.run_sel()):
            words[REG["RUN_SEL0"] + 4 * index] = word
        results = await self.apb.burst([(True, address, word, 0xF, 0) for address, word in words.items()])
        for (address, word), (_, error) in zip(words.items(), results):
            if error:
                self.scoreboard.error(f"APB write 0x{address:03x} = {word:#x}: PSLVERR")
            self.settings_written[address] = word

    async def prepare_apb(self, settings, faults=None):
        await self.set_faults(faults or {})
        for macro in sorted(settings.select):
            await self.faults.fill_seeded(macro, self.fill_seed(macro))
        await self.configure_apb(settings)

    async def wait_fuse_idle(self, limit=20_000):
        """Polls FUSE_STATUS until BUSY is low; returns the last status word."""
        for _ in range(limit // 4):
            status = await self.read(REG["FUSE_STATUS"])
            if not status & 1:
                return status
        self.scoreboard.error(f"fuse controller still busy: FUSE_STATUS {status:#x}")
        return status

    async def expect_error(self, bit, address, write=False, data=0, strb=0xF, prot=0, what=None):
        """One access that must fail with PSLVERR, set exactly bit in ERR and read 0."""
        what = what or f"{'write' if write else 'read'} 0x{address:03x}"
        rdata, error = await self.apb.access(address, write, data, strb, prot)
        self.scoreboard.check_equal(f"PSLVERR of {what}", int(error), 1)
        if not write:
            self.scoreboard.check_equal(f"PRDATA of failed {what}", rdata, 0)
        self.scoreboard.check_equal(f"ERR after {what}", await self.read(REG["ERR"]), bit)
        await self.write(REG["ERR"], 0xFFFF_FFFF)

    async def drain_apb(self, ctrl, limit=None):
        """Pops the entries of one controller's log through LOG_HEAD and LOG_POP over APB."""
        entries = []
        await self.write(REG["LOG_SEL"], ctrl)
        heads = [(False, REG["LOG_HEAD0"] + 4 * i, 0, 0xF, 0) for i in range(8)]
        while limit is None or len(entries) < limit:
            words = [data for data, _ in await self.apb.burst(heads)]
            unknown = [index for index, word in enumerate(words) if word is None]
            if unknown:
                # the entry is left out, so the comparison names it as missing
                self.scoreboard.error(f"LOG_HEAD of controller {ctrl}, entry {len(entries)}: words {unknown} unknown")
                break
            if not words[0] & 1:
                if any(words):
                    self.scoreboard.error(f"empty LOG_HEAD of controller {ctrl} reads {words}")
                break
            entries.append(LogEntry.from_head_words(words))
            await self.write(REG["LOG_POP"], 0)
        return entries

    async def read_results(self, drain_ctrls=(), method="apb"):
        """Logs, MACRO_DONE, MACRO_FAIL, RUN_CYCLES and RUN_STATUS over APB, which is far
        quicker than the TAP; method tdr or regs reads them through the TAP instead."""
        if method != "apb":
            return await super().read_results(drain_ctrls, method)
        seen = {"logs": {ctrl: await self.drain_apb(ctrl) for ctrl in drain_ctrls}}
        words = await self.apb.burst(
            [(False, REG["MACRO_DONE0"] + 4 * i, 0, 0xF, 0) for i in range(4)]
            + [(False, REG["MACRO_FAIL0"] + 4 * i, 0, 0xF, 0) for i in range(4)]
            + [(False, REG["RUN_CYCLES"], 0, 0xF, 0), (False, REG["RUN_STATUS"], 0, 0xF, 0)]
        )
        if any(error for _, error in words):
            self.scoreboard.error("PSLVERR reading the run results")
        values = [data for data, _ in words]
        seen["macro_done"] = values[0:4]
        seen["macro_fail"] = values[4:8]
        seen["run_cycles"] = values[8]
        seen["run_status"] = values[9]
        for name in ("ctrl_done", "ctrl_pass"):
            value = getattr(self.dut, name).value
            seen[name] = int(value) if value.is_resolvable else None
        return seen

    async def safety_status(self):
        return SafetyStatus(await self.read(REG["SAFETY_STATUS"]))

    async def fault_record(self, ctrl):
        await self.write(REG["FAULT_SEL"], ctrl)
        return await self.read(REG["FAULT_INFO"]), await self.read(REG["FAULT_WHERE"])

    async def wait_powerup(self, ctrls, max_cycles=400_000, step=256, restart=False):
        """Waits until no power-up run is active and every controller of ctrls reports
        POWERUP_DONE. With restart, first waits for a new run to clear POWERUP_DONE of
        ctrls, because the done bits of the last run stay until the next one starts."""
        mask = sum(1 << c for c in ctrls)
        waited = 0
        while restart:
            status = await self.safety_status()
            if status.powerup_active or not status.powerup_done & mask:
                break
            if waited > max_cycles:
                raise TimeoutError(f"no power-up run of controllers {mask:#04x} after {waited} clk: {status}")
            await self.clk_cycles(4)
            waited += 4
        while True:
            status = await self.safety_status()
            if not status.powerup_active and (status.powerup_done & mask) == mask:
                return status
            if waited > max_cycles:
                run_status = await self.read(REG["RUN_STATUS"])
                raise TimeoutError(f"power-up run of controllers {mask:#04x} not done after {waited} clk: {status}, "
                                   f"RUN_STATUS {run_status:#010x}")
            await self.clk_cycles(step)
            waited += step

    # memory contents through the back door

    def random_words(self, macro):
        width = self.table[macro]["width"]
        return [self.rng_data.getrandbits(width) for _ in range(self.table[macro]["depth"])]

    async def load_words(self, macro, words):
        for address, word in enumerate(words):
            await self.faults.poke(macro, address, word)

    async def dump_words(self, macro, addresses=None):
        if addresses is None:
            addresses = range(self.table[macro]["depth"])
        return [await self.faults.peek(macro, address) for address in addresses]

    # window pins

    def stall(self, macro):
        return _bit(self.dut.func_stall.value, macro)

    def win_req(self, macro):
        return _bit(self.dut.win_req.value, macro)

    def pins(self, macro):
        """(ce, we, addr, wdata) on the macro pins in this cycle."""
        dut = self.dut
        ce = _bit(dut.mem_ce.value, macro)
        if ce != 1:
            return ce, None, None, None
        we = _bit(dut.mem_we.value, macro)
        addr = _field(dut.mem_addr.value, macro, 14)
        data = _field(dut.mem_wdata.value, macro, DATA_W) if we == 1 else None
        return ce, we, addr, data

    async def online_setup(self, enable=0, words=None, interval=None, timeout=None, macros=()):
        if words is not None:
            await self.write(REG["ONLINE_WORDS"], words)
        if interval is not None:
            await self.write(REG["ONLINE_INTERVAL"], interval)
        if timeout is not None:
            await self.write(REG["ONLINE_TIMEOUT"], timeout)
        sel = [0, 0, 0, 0]
        for macro in macros:
            sel[macro // 32] |= 1 << (macro % 32)
        for index, word in enumerate(sel):
            await self.write(REG["ONLINE_MACRO0"] + 4 * index, word)
        await self.write(REG["ONLINE_CTRL"], enable)

    async def online_count(self, ctrl):
        await self.write(REG["ONLINE_SEL"], ctrl)
        word = await self.read(REG["ONLINE_COUNT"])
        return word & 0xFFFF, word >> 16


def _cycle():
    return int(get_sim_time("ps")) // CLK_PERIOD_PS
