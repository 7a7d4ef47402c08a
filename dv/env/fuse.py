from cocotb.triggers import FallingEdge, RisingEdge

FUSE_WORDS = 256
WORD_MASK = 0xFFFF_FFFF


class FusePort:
    """Back door and fault masks of the testbench's eFuse model."""

    def __init__(self, dut):
        self.dut = dut
        self.present = hasattr(dut, "tb_fuse_bd_we")
        # per-word fault masks as last written, so a test can read them back
        self.no_program = {}
        self.read_one = {}
        if not self.present:
            return
        dut.tb_fuse_fault_we.value = 0
        dut.tb_fuse_fault_addr.value = 0
        dut.tb_fuse_fault_no_pgm.value = 0
        dut.tb_fuse_fault_read_one.value = 0
        dut.tb_fuse_bd_we.value = 0
        dut.tb_fuse_bd_clear.value = 0
        dut.tb_fuse_bd_addr.value = 0
        dut.tb_fuse_bd_wdata.value = 0

    def _need(self):
        if not self.present:
            raise RuntimeError("this testbench has no eFuse model ports")

    async def _pulse(self, strobe):
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        strobe.value = 0

    async def clear(self):
        """Every word blank and every fault removed."""
        self._need()
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tb_fuse_bd_clear.value = 1
        await self._pulse(dut.tb_fuse_bd_clear)
        self.no_program = {}
        self.read_one = {}

    async def write(self, address, word):
        self._need()
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tb_fuse_bd_addr.value = address
        dut.tb_fuse_bd_wdata.value = word & WORD_MASK
        dut.tb_fuse_bd_we.value = 1
        await self._pulse(dut.tb_fuse_bd_we)

    async def write_image(self, image):
        """image maps word addresses to words; the other words are left as they are."""
        for address in sorted(image):
            await self.write(address, image[address])

    async def read(self, address):
        """Stored word, without the bits that read as 1."""
        self._need()
        dut = self.dut
        dut.tb_fuse_bd_addr.value = address
        await FallingEdge(dut.clk)
        return int(dut.tb_fuse_bd_rdata.value)

    async def read_image(self, words=FUSE_WORDS):
        return [await self.read(address) for address in range(words)]

    async def set_faults(self, address, no_program=0, read_one=0):
        """Bits of one word that do not program, and bits that read as 1."""
        self._need()
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tb_fuse_fault_addr.value = address
        dut.tb_fuse_fault_no_pgm.value = no_program & WORD_MASK
        dut.tb_fuse_fault_read_one.value = read_one & WORD_MASK
        dut.tb_fuse_fault_we.value = 1
        await self._pulse(dut.tb_fuse_fault_we)
        self.no_program[address] = no_program & WORD_MASK
        self.read_one[address] = read_one & WORD_MASK

    def reads(self):
        return int(self.dut.tb_fuse_rd_count.value)

    def programs(self):
        return int(self.dut.tb_fuse_pgm_count.value)
