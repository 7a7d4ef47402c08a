from dataclasses import dataclass
from enum import IntEnum

from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge

FAULT_SLOTS = 16


class FaultKind(IntEnum):
    NONE = 0
    STUCK = 1
    TRANS_UP = 2
    TRANS_DOWN = 3
    CFIN_RISE = 4
    CFIN_FALL = 5
    CFID_RISE = 6
    CFID_FALL = 7
    AD_ALIAS = 8
    AD_MULTI = 9
    READ_DESTRUCTIVE = 10
    RETENTION = 11
    PORT_READ_DISTURB = 12
    PORT_WRITE_DISTURB = 13


@dataclass
class Fault:
    kind: FaultKind
    addr_a: int = 0
    bit_a: int = 0
    addr_v: int = 0
    bit_v: int = 0
    value: int = 0
    cycles: int = 0

    def as_dict(self):
        return {
            "kind": int(self.kind),
            "addr_a": self.addr_a,
            "bit_a": self.bit_a,
            "addr_v": self.addr_v,
            "bit_v": self.bit_v,
            "value": self.value,
            "cycles": self.cycles,
        }


# macros whose fault table holds an entry, over every test of one simulation
PROGRAMMED = set()

MASK64 = (1 << 64) - 1


def fill_mix(seed, index):
    z = (seed + (index + 1) * 0x9E37_79B9_7F4A_7C15) & MASK64
    z = ((z ^ (z >> 30)) * 0xBF58_476D_1CE4_E5B9) & MASK64
    z = ((z ^ (z >> 27)) * 0x94D0_49BB_1331_11EB) & MASK64
    return z ^ (z >> 31)


def fill_words(seed, depth, width):
    """Contents that a seeded fill leaves in an SRAM model, word by word."""
    chunks = range((width + 63) // 64)
    mask = (1 << width) - 1
    return [sum(fill_mix(seed, 4 * address + k) << (64 * k) for k in chunks) & mask for address in range(depth)]


class FaultPort:
    """Writes the SRAM models' fault tables and their backdoor through the testbench ports."""

    def __init__(self, dut):
        self.dut = dut
        self.tables = {}
        dut.tb_fault_we.value = 0
        dut.tb_fault_macro.value = 0
        dut.tb_fault_index.value = 0
        dut.tb_fault_kind.value = 0
        dut.tb_fault_addr_a.value = 0
        dut.tb_fault_bit_a.value = 0
        dut.tb_fault_addr_v.value = 0
        dut.tb_fault_bit_v.value = 0
        dut.tb_fault_value.value = 0
        dut.tb_fault_cycles.value = 0
        dut.tb_bd_we.value = 0
        dut.tb_bd_fill.value = 0
        dut.tb_bd_clear.value = 0
        dut.tb_bd_macro.value = 0
        dut.tb_bd_addr.value = 0
        dut.tb_bd_wdata.value = 0

    async def _slot(self, macro, index, fault):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tb_fault_macro.value = macro
        dut.tb_fault_index.value = index
        dut.tb_fault_kind.value = int(fault.kind)
        dut.tb_fault_addr_a.value = fault.addr_a
        dut.tb_fault_bit_a.value = fault.bit_a
        dut.tb_fault_addr_v.value = fault.addr_v
        dut.tb_fault_bit_v.value = fault.bit_v
        dut.tb_fault_value.value = fault.value
        dut.tb_fault_cycles.value = fault.cycles
        dut.tb_fault_we.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.tb_fault_we.value = 0

    async def program(self, macro, faults):
        if len(faults) > FAULT_SLOTS:
            raise ValueError(f"macro {macro}: {len(faults)} faults, {FAULT_SLOTS} slots")
        padded = list(faults) + [Fault(FaultKind.NONE)] * (FAULT_SLOTS - len(faults))
        for index, fault in enumerate(padded):
            await self._slot(macro, index, fault)
        self.tables[macro] = list(faults)
        if faults:
            PROGRAMMED.add(macro)
        else:
            PROGRAMMED.discard(macro)

    async def clear(self, macro):
        await self.program(macro, [])

    async def fill(self, macro, value):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tb_bd_macro.value = macro
        dut.tb_bd_wdata.value = value
        dut.tb_bd_fill.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.tb_bd_fill.value = 0

    async def fill_seeded(self, macro, seed):
        """Every word of the macro from fill_words(seed, ...): bd_fill and bd_we together."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tb_bd_macro.value = macro
        dut.tb_bd_wdata.value = seed & MASK64
        dut.tb_bd_fill.value = 1
        dut.tb_bd_we.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.tb_bd_fill.value = 0
        dut.tb_bd_we.value = 0

    async def forget(self, macro):
        """Every word and spare of the macro back to X, as the model's unknown start."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tb_bd_macro.value = macro
        dut.tb_bd_clear.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.tb_bd_clear.value = 0

    async def poke(self, macro, address, value):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tb_bd_macro.value = macro
        dut.tb_bd_addr.value = address
        dut.tb_bd_wdata.value = value
        dut.tb_bd_we.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.tb_bd_we.value = 0

    async def peek(self, macro, address):
        """Stored word without fault effects; None when any bit is X."""
        dut = self.dut
        dut.tb_bd_macro.value = macro
        dut.tb_bd_addr.value = address
        # a caller's timer can end on a falling edge, which would then fire before the new
        # address is applied and return the previous word
        await ReadWrite()
        await FallingEdge(dut.clk)
        value = dut.tb_bd_rdata.value
        return int(value) if value.is_resolvable else None


PORT_KINDS = (FaultKind.PORT_READ_DISTURB, FaultKind.PORT_WRITE_DISTURB)
STATIC_KINDS = tuple(k for k in FaultKind if k not in (FaultKind.NONE, FaultKind.RETENTION) and k not in PORT_KINDS)
TWO_PORT_KINDS = STATIC_KINDS + PORT_KINDS


def random_faults(rng, macro, count, addresses, kinds=STATIC_KINDS, ports=None):
    """count faults on the given logical addresses of one macro (a model MacroConfig); decoder
    faults never share an aggressor address, couplings never act on their own cell and port
    faults never on their own word. Port kinds are drawn for a two-port macro only, whose
    port count is taken from the macro unless given."""
    if ports is None:
        ports = getattr(macro, "ports", 1)
    if ports != 2 and any(k in PORT_KINDS for k in kinds):
        kinds = tuple(k for k in kinds if k not in PORT_KINDS)
        if not kinds:
            raise ValueError(f"{macro.name}: port faults need a two-port macro")
    faults = []
    decoder_sources = set()
    while len(faults) < count:
        kind = rng.choice(kinds)
        addr_a = rng.choice(addresses)
        addr_v = rng.choice(addresses)
        bit_a = rng.randrange(macro.width)
        bit_v = rng.randrange(macro.width)
        if kind in (FaultKind.AD_ALIAS, FaultKind.AD_MULTI):
            if addr_a == addr_v or addr_a in decoder_sources:
                continue
            decoder_sources.add(addr_a)
        if FaultKind.CFIN_RISE <= kind <= FaultKind.CFID_FALL and (addr_a, bit_a) == (addr_v, bit_v):
            continue
        if kind in PORT_KINDS and addr_a == addr_v:
            continue
        faults.append(Fault(kind, addr_a, bit_a, addr_v, bit_v, rng.randint(0, 1), rng.randint(50, 400)))
    return faults
