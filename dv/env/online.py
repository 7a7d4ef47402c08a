from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ValueChange

from .functional import DATA_W, _bit, _field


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

    def stop(self):
        self.running = False
