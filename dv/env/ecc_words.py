"""Whole words written to an ECC entry through the functional port and read back through the
code, against the model's owner view of the entry."""

from cocotb.triggers import FallingEdge

from .ecc import EccOwner, EccRegs, FlagMonitor, Op, model_ecc_macro
from .functional import _bit

from model.ecc_record import ErrorRecord, FaultReport  # noqa: E402  (dv/ is on the path once env is imported)


class EccWords:
    """Owner of one ECC entry beside the model. Writes carry random bits from D up to the
    port's width, which the collar ignores, and every read is compared with the model's
    corrected data and flags. The events of the reads feed the model of the controller's
    error record and, in the safety build, its fault report.

    The flag monitor runs to the end of the test. Cancelling it while it waits on First
    failed the test in the simulator's cocotb, so it is left to the end-of-test clean-up."""

    def __init__(self, bench, macro, rng, port_width, faults=()):
        self.bench = bench
        self.macro = macro
        self.config = bench.mtable[macro]
        self.rng = rng
        self.port_width = port_width
        self.faults = list(faults)
        self.owner = EccOwner(bench)
        self.monitor = FlagMonitor(bench)
        self.model = model_ecc_macro(bench, macro, self.faults)
        self.record = ErrorRecord()
        self.report = FaultReport()
        self.flags = []
        self.recorded = 0

    async def program_faults(self):
        """The macro model's fault table, where the macro does not hold these faults yet."""
        await self.bench.set_faults({self.macro: self.faults} if self.faults else {})

    async def write(self, words):
        d = self.config.data_width
        for address, data in words.items():
            wide = data | (self.rng.getrandbits(self.port_width - d) << d)
            await self._issue(Op(self.macro, write_addr=address, data=wide))
            self.model.write(address, data)
        await self.owner.release()

    async def read(self, addresses, what):
        """Reads the addresses on consecutive cycles and compares each read's data, bits from
        D up included, and both flags with the model. Returns the model's reads."""
        score = self.bench.scoreboard
        latency = self.config.read_latency + 1
        expected = []
        for address in addresses:
            cycle = await self._issue(Op(self.macro, read_addr=address))
            result = self.model.read(address)
            expected.append((address, cycle, result))
            event = self.model.event(address, result)
            if event is not None:
                self.flags.append((cycle + latency, event))
        await self.owner.release()
        await self.owner.settle()
        seen = {(sample.addr, sample.cycle): sample for sample in self.owner.take()}
        for address, cycle, result in expected:
            sample = seen.get((address, cycle))
            name = f"{what}: macro {self.macro} word {address}"
            if sample is None:
                score.error(f"{name}: read not sampled")
                continue
            score.check_equal(f"{name} func_rdata", sample.data, result.data)
            score.check_equal(f"{name} flags (corrected, uncorrectable)", (sample.corrected, sample.uncorrectable),
                              (result.corrected, result.uncorrectable))
        flagged = sum(result.corrected + result.uncorrectable for _, _, result in expected)
        self.bench.log.info("%s: %d reads of macro %d compared, %d of them flagged", what, len(expected), self.macro,
                            flagged)
        return [result for _, _, result in expected]

    async def _issue(self, op):
        cycle = await self.owner.issue([op])
        if _bit(self.bench.dut.func_stall.value, self.macro) != 0:
            self.bench.scoreboard.error(f"macro {self.macro}: func_stall high at a functional access")
        return cycle

    def check_flags(self, what):
        """Every cycle with a flag high, of any macro, against the model's reads, and no flag
        ever unknown."""
        score = self.bench.scoreboard
        seen = [(s.cycle, s.macro, s.corrected, s.uncorrectable) for s in self.monitor.samples]
        expected = [(cycle, e.macro, int(not e.uncorrectable), int(e.uncorrectable)) for cycle, e in self.flags]
        score.check_equal(f"{what}: cycles with a flag high", seen, expected)
        score.check_equal(f"{what}: cycles with a flag unknown", self.monitor.unknown[:4], [])

    async def check_record(self, what, safety=False):
        """The controller's error record, and in the safety build its fault report, after the
        events of every read so far. Waits out the record's L + 5 cycles first."""
        bench = self.bench
        for _ in range(bench.link_stages + 8):
            await FallingEdge(bench.dut.clk)
        for _, event in self.flags[self.recorded:]:
            self.record.step([event])
            self.report.step(events=[event])
        self.recorded = len(self.flags)
        seen = await EccRegs(bench).check(self.config.ctrl, self.record, what)
        bench.log.info("%s: ECC_COUNT, ECC_EVENT and ECC_ADDR %s, model %s", what, seen, self.record.words())
        if safety:
            info, where = await bench.fault_record(self.config.ctrl)
            score = bench.scoreboard
            score.check_equal(f"{what}: FAULT_INFO", info, self.report.info_word())
            score.check_equal(f"{what}: FAULT_WHERE", where, self.report.where_word())
            value = bench.dut.safety_error.value
            seen = int(value) if value.is_resolvable else None
            score.check_equal(f"{what}: safety_error", seen, int(self.report.safety_error) << self.config.ctrl)
