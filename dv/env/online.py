from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer, ValueChange

from .functional import DATA_W, _bit, _field
from .resets import set_func_rst


@dataclass
class WindowTrace:
    macro: int
    req: int
    stall_rise: object = None
    stall_fall: object = None
    req_fall: object = None
    stall_held: bool = False
    ops: list = field(default_factory=list)
    errors: list = field(default_factory=list)

    @property
    def offline(self):
        if self.stall_rise is None or self.stall_fall is None:
            return None
        return self.stall_fall - self.stall_rise

    def addresses(self, words):
        """Addresses of the prediction pass: the window's words in up order. The pass ends one
        read before the first write, which belongs to the first element."""
        first_write = next((i for i, op in enumerate(self.ops) if op[1]), len(self.ops) + 1)
        return [addr for _, _, addr, _ in self.ops[:min(words, first_write - 1)]]


class WindowTracker:
    """Follows win_req, func_stall and the pins of a few macros every clk cycle while a
    window is requested or open, and keeps one trace per request."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.dut = bench.dut
        self.macros = list(macros)
        self.traces = []
        self.current = {}
        self.closing = []
        self.running = True
        self.task = cocotb.start_soon(self._run())

    def _busy(self):
        return bool(self.current) or bool(self.closing) or any(
            _bit(self.dut.win_req.value, m) == 1 for m in self.macros
        )

    async def _run(self):
        dut = self.dut
        while self.running:
            if not self._busy():
                await ValueChange(dut.win_req)
            await FallingEdge(dut.clk)
            cycle = self.bench.cycle()
            for macro in self.macros:
                self._sample(macro, cycle)
            # safety_error in the cycle in which the request falls and the two after it
            value = dut.safety_error.value
            bits = int(value) if value.is_resolvable else None
            for trace in list(self.closing):
                trace.errors.append(bits)
                if len(trace.errors) == 3:
                    self.closing.remove(trace)

    def _sample(self, macro, cycle):
        dut = self.dut
        req = _bit(dut.win_req.value, macro) == 1
        stall = _bit(dut.func_stall.value, macro) == 1
        trace = self.current.get(macro)
        if trace is None:
            if not req:
                return
            trace = WindowTrace(macro, cycle)
            self.current[macro] = trace
            self.traces.append(trace)
        if stall and trace.stall_rise is None and trace.req_fall is None:
            trace.stall_rise = cycle
        if trace.stall_rise is not None and trace.stall_fall is None:
            # the release drops both; a stall that stays up belongs to what follows the window
            if not stall or not req:
                trace.stall_fall = cycle
                trace.stall_held = stall
            elif _bit(dut.mem_ce.value, macro) == 1:
                write = _bit(dut.mem_we.value, macro) == 1
                addr = _field(dut.mem_addr.value, macro, 14)
                data = _field(dut.mem_wdata.value, macro, DATA_W) if write else None
                trace.ops.append((cycle, write, addr, data))
        if not req and trace.req_fall is None:
            trace.req_fall = cycle
            self.closing.append(trace)
        if trace.req_fall is not None and (trace.stall_rise is None or trace.stall_fall is not None):
            del self.current[macro]

    def opened(self, macro=None):
        return [t for t in self.traces if t.stall_rise is not None and (macro is None or t.macro == macro)]

    async def reach(self, macro, index, ops, limit=20_000):
        """The index-th opened window of macro once it has issued ops operations, checked at
        each falling edge of clk, or None after limit cycles."""
        waited = 0
        while True:
            opened = self.opened(macro)
            if len(opened) > index and len(opened[index].ops) >= ops:
                return opened[index]
            waited += 1
            if waited > limit:
                return None
            await FallingEdge(self.dut.clk)

    def stop(self):
        self.running = False


class EdgeLog:
    """Records every change of win_req[m] and func_stall[m] of one macro, sampled at the
    falling edge of clk, as (cycle, signal, value)."""

    def __init__(self, bench, macro):
        self.bench = bench
        self.macro = macro
        self.events = []
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        last = {}
        while self.running:
            await FallingEdge(dut.clk)
            now = {
                "win_req": _bit(dut.win_req.value, self.macro),
                "func_stall": _bit(dut.func_stall.value, self.macro),
            }
            for name, value in now.items():
                if last.get(name) != value:
                    self.events.append((self.bench.cycle(), name, value))
            last = now

    def rises(self, name, after=None):
        return [c for c, n, v in self.events if n == name and v == 1 and (after is None or c >= after)]

    def falls(self, name, after=None):
        return [c for c, n, v in self.events if n == name and v == 0 and (after is None or c >= after)]

    def stop(self):
        self.running = False


class ResetAtGrant:
    """Asserts rst_n, func_rst_n[ctrl] or both, offset falling edges of clk after the one in
    which the owner raises win_gnt[macro] and 700 ps into that cycle, and releases them
    after hold rising edges. The func_rst_n bits of other controllers keep the level."""

    def __init__(self, bench, macro, ctrl, kind, offset, hold=4, released=0xFF):
        self.bench = bench
        self.macro = macro
        self.ctrl = ctrl
        self.kind = kind
        self.offset = offset
        self.hold = hold
        self.released = released
        self.grant = None
        self.asserted = None
        self.task = None
        bench.granter.on_grant = self._granted

    def _granted(self, macro):
        if macro == self.macro and self.task is None:
            self.grant = self.bench.cycle()
            self.task = cocotb.start_soon(self._strike())

    async def _strike(self):
        dut = self.bench.dut
        for _ in range(self.offset):
            await FallingEdge(dut.clk)
        # between edges: the resets are asynchronous
        await Timer(700, unit="ps")
        self.asserted = self.bench.cycle()
        if self.kind in ("rst_n", "both"):
            dut.rst_n.value = 0
        if self.kind in ("func_rst_n", "both"):
            set_func_rst(dut, self.released & ~(1 << self.ctrl))
        await ClockCycles(dut.clk, self.hold)
        await Timer(700, unit="ps")
        dut.rst_n.value = 1
        set_func_rst(dut, self.released)

    @property
    def done(self):
        return self.task is not None and self.task.done()

    def detach(self):
        if self.bench.granter.on_grant == self._granted:
            self.bench.granter.on_grant = None


@dataclass
class PinCycle:
    cycle: int
    req: int
    gnt: int
    stall: int
    op: object


class PinRecorder:
    """Samples win_req, win_gnt, func_stall and the macro pins of a few macros at every
    falling edge of clk while it runs; op is (write, addr, data) or None."""

    def __init__(self, bench, macros):
        self.bench = bench
        self.macros = list(macros)
        self.samples = {m: [] for m in self.macros}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = self.bench.cycle()
            req = dut.win_req.value
            gnt = dut.win_gnt.value
            stall = dut.func_stall.value
            ce = dut.mem_ce.value
            we = dut.mem_we.value
            for macro in self.macros:
                op = None
                if _bit(ce, macro) == 1:
                    write = _bit(we, macro) == 1
                    addr = _field(dut.mem_addr.value, macro, 14)
                    data = _field(dut.mem_wdata.value, macro, DATA_W) if write else None
                    op = (write, addr, data)
                self.samples[macro].append(PinCycle(cycle, _bit(req, macro), _bit(gnt, macro), _bit(stall, macro), op))

    def ops(self, macro, first=None, last=None):
        return [(s.cycle, s.op) for s in self.samples[macro]
                if s.op is not None and (first is None or s.cycle >= first) and (last is None or s.cycle <= last)]

    def edges(self, macro, name):
        """(cycle, value) of every change of req, gnt or stall."""
        changes = []
        last = None
        for sample in self.samples[macro]:
            value = getattr(sample, name)
            if value != last:
                changes.append((sample.cycle, value))
                last = value
        return changes

    def stop(self):
        self.task.cancel()
