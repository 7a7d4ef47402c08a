import os
import random
from collections import deque, namedtuple

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLK_PERIOD_PS = 2353
ADDR_W = 14
SYND_W = 9

ECC_RAW, ECC_THROUGH, ECC_INJECT1, ECC_INJECT2 = range(4)
CLASS_NONE, CLASS_CORRECTED, CLASS_UNCORRECTABLE = range(3)

Decoded = namedtuple("Decoded", "data syndrome ecc_class")
Expected = namedtuple("Expected", "name step data syndrome ecc_class addr")


# code of the specification, written from its rule and independent of the RTL codec

def check_bits(data_bits):
    check = 2
    while (1 << (check - 1)) - check < data_bits:
        check += 1
    return check


def columns(data_bits):
    check = check_bits(data_bits)
    data_columns = [value for weight in range(3, check + 1, 2) for value in range(1 << check)
                    if bin(value).count("1") == weight]
    return data_columns[:data_bits] + [1 << bit for bit in range(check)]


class Code:
    def __init__(self, data_bits):
        self.data_bits = data_bits
        self.check = check_bits(data_bits)
        self.width = data_bits + self.check
        self.columns = columns(data_bits)
        self.position = {column: bit for bit, column in enumerate(self.columns)}
        self.data_mask = (1 << data_bits) - 1
        self.raw_mask = (1 << self.width) - 1

    def syndrome(self, word):
        value = 0
        for bit in range(self.width):
            if word >> bit & 1:
                value ^= self.columns[bit]
        return value

    def encode(self, data):
        data &= self.data_mask
        word = data
        for check in range(self.check):
            parity = 0
            for bit in range(self.data_bits):
                if data >> bit & 1 and self.columns[bit] >> check & 1:
                    parity ^= 1
            word |= parity << (self.data_bits + check)
        return word

    def decode(self, word):
        syndrome = self.syndrome(word)
        data = word & self.data_mask
        if syndrome == 0:
            return Decoded(data, 0, CLASS_NONE)
        if syndrome in self.position:
            bit = self.position[syndrome]
            if bit < self.data_bits:
                data ^= 1 << bit
            return Decoded(data, syndrome, CLASS_CORRECTED)
        return Decoded(data, syndrome, CLASS_UNCORRECTABLE)


def code_self_check():
    # worked example of the specification
    code = Code(8)
    assert code.check == 5 and code.columns[:8] == [0b00111, 0b01011, 0b01101, 0b01110,
                                                     0b10011, 0b10101, 0b10110, 0b11001]
    assert code.encode(0xA5) == 0x6A5
    assert code.decode(0x6A5) == Decoded(0xA5, 0, CLASS_NONE)
    assert code.decode(0x6AD) == Decoded(0xA5, 0b01110, CLASS_CORRECTED)
    assert code.decode(0x6A6) == Decoded(0xA6, 0b01100, CLASS_UNCORRECTABLE)
    assert [check_bits(bits) for bits in (8, 16, 32, 64, 128, 135)] == [5, 6, 7, 8, 9, 9]


class Bench:
    """Drives the collar one clk cycle at a time and checks every cycle against a mirror of
    the macro, the code above and the timing of the specification."""

    PULSES = ("func_ce", "func_we", "func_re", "lane_ce", "lane_we", "lane_re", "lane_pop",
              "poke_en", "run_clear", "run_abort", "finish", "clear_cells")

    def __init__(self, dut):
        self.dut = dut
        self.data_bits = int(os.environ["COLLAR_DATA_BITS"])
        self.read_latency = int(os.environ["COLLAR_READ_LATENCY"])
        self.two_port = int(os.environ["COLLAR_PORTS"]) == 2
        self.test_latency = self.read_latency + 1
        self.code = Code(self.data_bits)
        self.width = self.code.width
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", 1)))
        self.step_count = 0
        self.errors = []
        self.checks = 0
        self.level = {"rst_n": 0, "func_rst_n": 0, "run_en": 0, "ecc_mode": ECC_RAW}
        self.cells = {}
        self.func_pending = {}
        self.func_rst_steps = set()
        self.run_count = 0
        self.test_held = None
        self.test_returns = deque()
        self.hold_pop = False
        self.peek_addr = 0
        self.flag_count = 0
        self.pop_count = 0
        self.window = {}
        self.window_held = None
        self.checking = False

    # clock, reset and levels

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_PERIOD_PS // 2).start(
            start_high=False)
        self.depth = None
        self.apply({})
        # every word starts at 0, the encoded word of data 0
        await self.step(clear_cells=1)
        await self.idle(2)
        self.checking = True
        assert int(dut.cfg_width.value) == self.width, "bench and tb disagree on the width"
        self.depth = int(dut.cfg_depth.value)
        self.level["rst_n"] = 1
        self.level["func_rst_n"] = 1
        await self.idle(2)
        dut._log.info("collar bench: %d data bits, width %d, read latency %d, %s port",
                      self.data_bits, self.width, self.read_latency,
                      "two" if self.two_port else "one")

    def apply(self, inputs):
        dut = self.dut
        for name in self.PULSES:
            getattr(dut, name).value = inputs.get(name, 0)
        for name, value in self.level.items():
            getattr(dut, name).value = value
        for name in ("func_addr", "func_raddr", "lane_addr", "lane_raddr", "poke_addr"):
            getattr(dut, name).value = inputs.get(name, self.rng.getrandbits(ADDR_W))
        for name in ("func_wdata", "func_mask", "lane_wdata", "lane_inject", "poke_flip"):
            getattr(dut, name).value = inputs.get(name, self.rng.getrandbits(144))
        dut.peek_addr.value = self.peek_addr

    async def apply_window(self, window):
        # the window bus moves only at the rising edge of clk, as the online engine drives it
        await RisingEdge(self.dut.clk)
        dut = self.dut
        dut.win_req.value = window.get("req", 0)
        dut.win_gnt.value = window.get("gnt", 0)
        dut.win_open.value = window.get("open", 0)
        dut.win_ce.value = window.get("ce", 0)
        dut.win_we.value = window.get("we", 0)
        dut.win_addr.value = window.get("addr", 0)
        dut.win_wdata.value = window.get("wdata", 0)

    def sample(self):
        dut = self.dut
        event = dut.ecc_event.value.to_unsigned()
        return {
            "func_rdata": dut.func_rdata.value.to_unsigned(),
            "corrected": int(dut.func_ecc_corrected.value),
            "uncorrectable": int(dut.func_ecc_uncorrectable.value),
            "event_valid": event >> (1 + ADDR_W + SYND_W) & 1,
            "event_uncorrectable": event >> (ADDR_W + SYND_W) & 1,
            "event_addr": event >> SYND_W & ((1 << ADDR_W) - 1),
            "event_syndrome": event & ((1 << SYND_W) - 1),
            "func_stall": int(dut.func_stall.value),
            "test_mode": int(dut.test_mode.value),
            "lane_rdata": dut.lane_rdata.value.to_unsigned(),
            "lane_syndrome": dut.lane_syndrome.value.to_unsigned(),
            "lane_class": dut.lane_class.value.to_unsigned(),
            "peek_word": dut.peek_word.value.to_unsigned(),
            "win_rdata": dut.win_rdata.value.to_unsigned(),
        }

    def error(self, text):
        self.errors.append(f"cycle {self.step_count}: {text}")
        self.dut._log.error("cycle %d: %s", self.step_count, text)

    def expect(self, what, seen, expected):
        self.checks += 1
        if seen != expected:
            self.error(f"{what} is {seen:#x}, expected {expected:#x}")

    # one clk cycle

    async def step(self, func=None, lane=None, poke=None, window=None, **pulses):
        """func: ("r", addr), ("w", addr, data) or, on two ports, ("rw", waddr, data, raddr);
        lane: ("r", addr) or ("w", addr, data, inject); poke: (addr, flip); window: the
        window bus and request from the next rising edge, taken on the edge after it."""
        await FallingEdge(self.dut.clk)
        now = self.step_count
        seen = self.sample()
        if self.checking:
            self.check_owner(now, seen)
            self.check_peek(seen)
        self.window_performed(now, seen)
        inputs = dict(pulses)
        run = self.level["run_en"] == 1

        # owner
        if func is not None:
            self.owner_inputs(func, inputs)
            if not seen["func_stall"]:
                self.owner_performed(now, func)

        # test port: the held operation reaches the pins in this run cycle
        if run and self.test_held is not None and not (inputs.get("run_clear") or
                                                       inputs.get("run_abort")):
            self.test_performed(self.test_held)
        if run or inputs.get("run_clear") or inputs.get("run_abort"):
            self.test_held = None
        if lane is not None:
            if not seen["test_mode"]:
                self.error("bench issued a test operation outside test mode")
            self.lane_inputs(lane, inputs)
            if run:
                self.test_held = (lane, self.level["ecc_mode"])
        self.pop(seen, inputs, run)
        if run:
            self.run_count += 1

        if poke is not None:
            inputs.update(poke_en=1, poke_addr=poke[0], poke_flip=poke[1])
            self.cells[poke[0]] = self.cells.get(poke[0], 0) ^ poke[1]
        if self.level["func_rst_n"] == 0:
            self.func_rst_steps.add(now)
        self.apply(inputs)
        self.window_held = window
        await self.apply_window(window or {})
        self.step_count += 1
        return seen

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    # owner's side

    def owner_inputs(self, func, inputs):
        kind = func[0]
        if kind == "r" and self.two_port:
            inputs.update(func_re=1, func_raddr=func[1])
        elif kind == "r":
            inputs.update(func_ce=1, func_we=0, func_addr=func[1])
        elif kind == "w":
            inputs.update(func_ce=1, func_we=1, func_addr=func[1], func_wdata=func[2])
        else:
            inputs.update(func_ce=1, func_we=1, func_addr=func[1], func_wdata=func[2],
                          func_re=1, func_raddr=func[3])

    def owner_performed(self, now, func):
        kind = func[0]
        read_addr = func[1] if kind == "r" else func[3] if kind == "rw" else None
        if read_addr is not None:
            word = self.cells.get(read_addr, 0)
            collision = kind == "rw" and func[1] == read_addr
            self.func_pending[now + self.test_latency] = (now, read_addr, word, collision)
        if kind in ("w", "rw"):
            # the mask is not used: every write of an ECC entry is a whole word
            self.cells[func[1]] = self.code.encode(func[2])
            self.peek_addr = func[1]

    def check_owner(self, now, seen):
        pending = self.func_pending.pop(now, None)
        flagged = False
        if pending is not None:
            issued, addr, word, collision = pending
            cut = any(step in self.func_rst_steps for step in range(issued, now))
            if not collision and not cut:
                decoded = self.code.decode(word)
                self.expect("func_rdata", seen["func_rdata"], decoded.data)
                corrected = int(decoded.ecc_class == CLASS_CORRECTED)
                uncorrectable = int(decoded.ecc_class == CLASS_UNCORRECTABLE)
                self.expect("func_ecc_corrected", seen["corrected"], corrected)
                self.expect("func_ecc_uncorrectable", seen["uncorrectable"], uncorrectable)
                if corrected or uncorrectable:
                    flagged = True
                    self.expect("event valid", seen["event_valid"], 1)
                    self.expect("event class", seen["event_uncorrectable"], uncorrectable)
                    self.expect("event address", seen["event_addr"], addr)
                    self.expect("event syndrome", seen["event_syndrome"], decoded.syndrome)
                    self.flag_count += 1
        if not flagged:
            self.checks += 1
            if seen["corrected"] or seen["uncorrectable"] or seen["event_valid"]:
                self.error("ecc flag or event without a flagged functional read")
            elif seen["event_uncorrectable"] or seen["event_addr"] or seen["event_syndrome"]:
                self.error("ecc event fields set without an event")

    def check_peek(self, seen):
        self.expect(f"raw word at {self.peek_addr}", seen["peek_word"],
                    self.cells.get(self.peek_addr, 0))

    # online window: raw words both ways, returned on the window bus RL cycles later

    def window_performed(self, now, seen):
        expected = self.window.pop(now, None)
        if expected is not None:
            self.expect(f"window read of {expected[0]}", seen["win_rdata"], expected[1])
            self.pop_count += 1
        window = self.window_held
        if not window or not window.get("open") or not window.get("ce"):
            return
        if not seen["func_stall"]:
            self.error("bench opened the window bus outside the window's stall")
        addr = window["addr"]
        if window.get("we"):
            self.cells[addr] = window["wdata"] & self.code.raw_mask
            self.peek_addr = addr
        else:
            self.window[now + self.read_latency] = (addr, self.cells.get(addr, 0))

    # test side

    def lane_inputs(self, lane, inputs):
        if lane[0] == "r":
            inputs.update(lane_ce=1, lane_we=0, lane_addr=lane[1], lane_re=0)
        else:
            inputs.update(lane_ce=1, lane_we=1, lane_addr=lane[1], lane_wdata=lane[2],
                          lane_inject=lane[3], lane_re=0)

    def test_performed(self, held):
        lane, mode = held
        addr = lane[1]
        if lane[0] == "w":
            if mode == ECC_RAW:
                word = lane[2] & self.code.raw_mask
            else:
                word = (self.code.encode(lane[2]) ^ lane[3]) & self.code.raw_mask
            self.cells[addr] = word
            self.peek_addr = addr
        else:
            word = self.cells.get(addr, 0)
            if mode == ECC_RAW:
                expected = Decoded(word, 0, CLASS_NONE)
            else:
                expected = self.code.decode(word)
            # popped in run cycle i + RL + 2 of its issue in run cycle i, RL + 1 after this one
            self.test_returns.append((self.run_count + self.test_latency, expected, addr))

    def pop(self, seen, inputs, run):
        if not run or self.hold_pop or not self.test_returns:
            return
        due, expected, addr = self.test_returns[0]
        if due > self.run_count:
            return
        self.test_returns.popleft()
        inputs["lane_pop"] = 1
        self.expect(f"test read data of {addr}", seen["lane_rdata"], expected.data)
        self.expect(f"test read syndrome of {addr}", seen["lane_syndrome"], expected.syndrome)
        self.expect(f"test read class of {addr}", seen["lane_class"], expected.ecc_class)
        self.pop_count += 1

    async def enter_test(self, mode):
        self.level["ecc_mode"] = mode
        self.level["run_en"] = 1
        await self.step(run_clear=1)
        await self.idle(1)
        if not int(self.dut.test_mode.value):
            self.error("collar not in test mode after the run's clear")

    async def leave_test(self):
        await self.drain()
        await self.step(finish=1)
        self.level["run_en"] = 0
        await self.idle(2)

    async def drain(self):
        for _ in range(4 * self.test_latency + 8):
            if not self.test_returns and self.test_held is None:
                break
            await self.step()
        await self.idle(self.test_latency + 2)
        if self.test_returns:
            self.error(f"{len(self.test_returns)} test reads never returned")
            self.test_returns.clear()

    # helpers

    def random_addr(self):
        return self.rng.randrange(self.depth)

    def random_data(self):
        return self.rng.getrandbits(self.data_bits)

    def flips(self, count):
        return sum(1 << bit for bit in self.rng.sample(range(self.width), count))

    def finish_checks(self):
        self.dut._log.info("%d checks, %d flags, %d test reads returned", self.checks,
                           self.flag_count, self.pop_count)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def new_bench(dut):
    code_self_check()
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def functional_single_and_double_errors(dut):
    """Owner's writes and reads with none, one and two raw bits flipped in the macro."""
    bench = await new_bench(dut)
    for _ in range(40):
        addr = bench.random_addr()
        data = bench.random_data()
        await bench.step(func=("w", addr, data))
        await bench.step(func=("r", addr))
        for count in (1, 2):
            await bench.step(poke=(addr, bench.flips(count)))
            await bench.step(func=("r", addr))
            await bench.step(func=("w", addr, data))
        # back to back reads of words with errors
        other = bench.random_addr()
        await bench.step(poke=(addr, bench.flips(1)))
        await bench.step(poke=(other, bench.flips(bench.rng.choice((1, 2)))))
        await bench.step(func=("r", addr))
        await bench.step(func=("r", other))
        await bench.step(func=("r", addr))
    await bench.idle(bench.test_latency + 2)
    assert bench.flag_count > 0
    bench.finish_checks()


@cocotb.test()
async def two_port_collision(dut):
    """A read and a write of one address on one edge raise no flag; other addresses do."""
    bench = await new_bench(dut)
    if not bench.two_port:
        dut._log.info("single-port entry: a read and a write never meet, nothing to run")
        bench.finish_checks()
        return
    for _ in range(30):
        addr = bench.random_addr()
        other = (addr + 1 + bench.rng.randrange(bench.depth - 1)) % bench.depth
        await bench.step(func=("w", addr, bench.random_data()))
        await bench.step(func=("w", other, bench.random_data()))
        await bench.step(poke=(addr, bench.flips(bench.rng.choice((1, 2)))))
        await bench.step(poke=(other, bench.flips(1)))
        # same address: no flag whatever the word holds
        await bench.step(func=("rw", addr, bench.random_data(), addr))
        await bench.step(poke=(addr, bench.flips(1)))
        # another address: the read is flagged as usual
        await bench.step(func=("rw", addr, bench.random_data(), other))
    await bench.idle(bench.test_latency + 2)
    bench.finish_checks()


@cocotb.test()
async def func_rst_cuts_reads(dut):
    """func_rst_n cuts a read in flight, and no flag rises while it is asserted."""
    bench = await new_bench(dut)
    for cut_after in range(bench.test_latency):
        addr = bench.random_addr()
        await bench.step(func=("w", addr, bench.random_data()))
        await bench.step(poke=(addr, bench.flips(1 + cut_after % 2)))
        await bench.step(func=("r", addr))
        await bench.idle(cut_after)
        bench.level["func_rst_n"] = 0
        for _ in range(bench.test_latency + 2):
            await bench.step(func=("r", addr))
        bench.level["func_rst_n"] = 1
        await bench.step(func=("r", addr))
        await bench.idle(bench.test_latency + 2)
    bench.finish_checks()


@cocotb.test()
async def rst_during_functional_reads(dut):
    """rst_n alone leaves the owner's reads and their flags alone."""
    bench = await new_bench(dut)
    addrs = [bench.random_addr() for _ in range(4)]
    for addr in addrs:
        await bench.step(func=("w", addr, bench.random_data()))
        await bench.step(poke=(addr, bench.flips(bench.rng.choice((1, 2)))))
    bench.level["rst_n"] = 0
    for _ in range(3):
        for addr in addrs:
            await bench.step(func=("r", addr))
    bench.level["rst_n"] = 1
    for addr in addrs:
        await bench.step(func=("r", addr))
    await bench.idle(bench.test_latency + 2)
    assert bench.flag_count >= 16
    bench.finish_checks()


@cocotb.test()
async def window_stays_raw(dut):
    """An online window writes and reads raw words past the code, and its reads raise no
    flag; the owner's read just before the stall is still flagged."""
    bench = await new_bench(dut)
    for _ in range(4):
        addrs = bench.rng.sample(range(bench.depth), 4)
        for addr in addrs:
            await bench.step(func=("w", addr, bench.random_data()))
            await bench.step(poke=(addr, bench.flips(bench.rng.choice((1, 2)))))
        held = {"req": 1}
        await bench.step(func=("r", addrs[0]), window={"req": 1, "gnt": 1})
        await bench.step(func=("r", addrs[1]), window=held)
        await bench.step(func=("r", addrs[2]), window=held)
        for addr in addrs:
            raw = bench.rng.getrandbits(bench.width)
            await bench.step(func=("r", addr), window={"req": 1, "open": 1, "ce": 1, "we": 1,
                                                       "addr": addr, "wdata": raw})
            # the window bus is taken one edge after the step that gives it
            await bench.step(window={"req": 1, "open": 1})
            await bench.step(poke=(addr, bench.flips(bench.rng.choice((0, 1, 2)))),
                             window={"req": 1, "open": 1, "ce": 1, "addr": addr})
            await bench.step(window={"req": 1, "open": 1})
        await bench.idle(bench.read_latency + 1)
        await bench.step(window=held)
        await bench.idle(2)
        for addr in addrs:
            await bench.step(func=("r", addr))
        await bench.idle(bench.test_latency + 2)
    assert bench.pop_count > 0 and bench.flag_count > 0
    bench.finish_checks()


@cocotb.test()
async def test_modes(dut):
    """A test write and read in each mode, with the owner's read of the run's first edge
    still corrected."""
    bench = await new_bench(dut)
    for mode in (ECC_RAW, ECC_THROUGH, ECC_INJECT1, ECC_INJECT2):
        # an owner's read on the edge that enters test mode
        addr = bench.random_addr()
        await bench.step(func=("w", addr, bench.random_data()))
        await bench.step(poke=(addr, bench.flips(1)))
        bench.level["ecc_mode"] = mode
        bench.level["run_en"] = 1
        await bench.step(func=("r", addr), run_clear=1)
        await bench.idle(1)
        for position in range(bench.width):
            addr = bench.random_addr()
            if mode == ECC_RAW:
                data = bench.rng.getrandbits(bench.width)
            else:
                data = bench.random_data()
            inject = {ECC_INJECT1: 1 << position,
                      ECC_INJECT2: 1 << position | 1 << (position + 1) % bench.width}.get(mode, 0)
            await bench.step(lane=("w", addr, data, inject))
            await bench.step(lane=("r", addr))
        await bench.leave_test()
    bench.finish_checks()


@cocotb.test()
async def return_buffer_stop(dut):
    """RL + 2 test reads wait in the return buffer while the pop is withheld, then leave in
    order; then reads under a run clock enable that stops at random."""
    bench = await new_bench(dut)
    for mode in (ECC_RAW, ECC_THROUGH):
        await bench.enter_test(mode)
        addrs = bench.rng.sample(range(bench.depth), bench.test_latency + 1)
        for addr in addrs:
            data = bench.rng.getrandbits(bench.width if mode == ECC_RAW else bench.data_bits)
            await bench.step(lane=("w", addr, data, 0))
        for addr in addrs:
            await bench.step(poke=(addr, bench.flips(bench.rng.choice((0, 1, 2))))
                             if bench.rng.random() < 0.7 else None)
        bench.hold_pop = True
        for addr in addrs:
            await bench.step(lane=("r", addr))
        await bench.idle(bench.test_latency + 4)
        if int(dut.u_collar.return_count_q.value) != bench.test_latency + 1:
            bench.error("return buffer does not hold RL + 2 words with the pop withheld")
        bench.hold_pop = False
        await bench.drain()
        # the run clock stops at random with reads in flight
        for _ in range(60):
            bench.level["run_en"] = int(bench.rng.random() < 0.6)
            addr = bench.random_addr()
            if not bench.level["run_en"]:
                await bench.step()
            elif bench.rng.random() < 0.3:
                await bench.step(lane=("w", addr, bench.random_data(), 0))
            else:
                await bench.step(lane=("r", addr))
        bench.level["run_en"] = 1
        await bench.leave_test()
    assert bench.pop_count > 0
    bench.finish_checks()
