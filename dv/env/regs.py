from enum import IntEnum

from .pkg import CONST

IR_IDCODE = CONST["IR_IDCODE"]
IR_REG_ACCESS = CONST["IR_REG_ACCESS"]
IR_STATUS = CONST["IR_STATUS"]
IR_LOG = CONST["IR_LOG"]
IR_BYPASS = CONST["IR_BYPASS"]

REG_ACCESS_LEN = 46
STATUS_LEN = 32


class RegStatus(IntEnum):
    READY = 0
    BUSY = 1
    ERROR = 2
    ABORTED = 3


class RegError(Exception):
    def __init__(self, message, status=None, data=None):
        super().__init__(message)
        self.status = status
        self.data = data


class Reg:
    """Register access over the REG_ACCESS TDR with BUSY polling."""

    ID = CONST["REG_ID"]
    CONFIG = CONST["REG_CONFIG"]
    RUN_CTRL = CONST["REG_RUN_CTRL"]
    RUN_CFG = CONST["REG_RUN_CFG"]
    RUN_RANGE = CONST["REG_RUN_RANGE"]
    BUDGET = CONST["REG_BUDGET"]
    RUN_SEL0 = CONST["REG_RUN_SEL0"]
    RUN_STATUS = CONST["REG_RUN_STATUS"]
    RUN_CYCLES = CONST["REG_RUN_CYCLES"]
    ERR = CONST["REG_ERR"]
    MACRO_DONE0 = CONST["REG_MACRO_DONE0"]
    MACRO_FAIL0 = CONST["REG_MACRO_FAIL0"]
    PROG_SEL = CONST["REG_PROG_SEL"]
    PROG_DATA = CONST["REG_PROG_DATA"]
    LOG_SEL = CONST["REG_LOG_SEL"]
    LOG_STATUS = CONST["REG_LOG_STATUS"]
    LOG_POP = CONST["REG_LOG_POP"]
    LOG_HEAD0 = CONST["REG_LOG_HEAD0"]
    CTRL_STATUS0 = CONST["REG_CTRL_STATUS0"]
    REPAIR_SEL = CONST["REG_REPAIR_SEL"]
    REPAIR_STATUS = CONST["REG_REPAIR_STATUS"]
    REPAIR_ROWS = CONST["REG_REPAIR_ROWS"]
    REPAIR_COLS = CONST["REG_REPAIR_COLS"]
    UNREPAIRABLE0 = CONST["REG_UNREPAIRABLE0"]
    FUSE_CMD = CONST["REG_FUSE_CMD"]
    FUSE_STATUS = CONST["REG_FUSE_STATUS"]
    FUSE_COUNT = CONST["REG_FUSE_COUNT"]

    def __init__(self, tap, poll_limit=64):
        self.tap = tap
        self.poll_limit = poll_limit
        self.last_status = None
        # tck cycles in Run-Test/Idle between the GO scan and the first polling scan; without
        # them the first poll of every access captured BUSY
        self.settle = 16

    @staticmethod
    def word(address, write=False, data=0, go=True):
        return (data & 0xFFFFFFFF) | ((address & 0xFFF) << 32) | (int(write) << 44) | (int(go) << 45)

    async def scan(self, address=0, write=False, data=0, go=False):
        captured = await self.tap.shift_dr(
            REG_ACCESS_LEN, self.word(address, write, data, go), ir=IR_REG_ACCESS
        )
        return RegStatus((captured >> 32) & 3), captured & 0xFFFFFFFF

    async def poll(self):
        for _ in range(self.poll_limit):
            status, data = await self.scan()
            if status != RegStatus.BUSY:
                return status, data
        raise RegError(f"bridge BUSY after {self.poll_limit} polls", RegStatus.BUSY)

    async def _issue(self, address, write, data):
        """GO scan that sets GO only when its own capture shows the bridge idle: the status
        bits leave before GO is shifted in."""

        def hook(index, captured):
            if index == 45:
                return int(((captured >> 32) & 3) != RegStatus.BUSY)
            return None

        for _ in range(self.poll_limit):
            captured = await self.tap.shift_dr(
                REG_ACCESS_LEN, self.word(address, write, data, True), hook=hook, ir=IR_REG_ACCESS
            )
            if (captured >> 32) & 3 != RegStatus.BUSY:
                return
        raise RegError(f"bridge BUSY after {self.poll_limit} polls", RegStatus.BUSY)

    async def access(self, address, write=False, data=0):
        await self._issue(address, write, data)
        if self.settle:
            await self.tap.idle(self.settle)
        status, rdata = await self.poll()
        self.last_status = status
        return status, rdata

    async def read(self, address, expect=RegStatus.READY):
        status, data = await self.access(address)
        if expect is not None and status != expect:
            raise RegError(f"read 0x{address:03x}: {status.name}, expected {expect.name}", status, data)
        return data

    async def write(self, address, data, expect=RegStatus.READY):
        status, rdata = await self.access(address, True, data)
        if expect is not None and status != expect:
            raise RegError(f"write 0x{address:03x}: {status.name}, expected {expect.name}", status)
        return rdata

    async def status_tdr(self):
        word = await self.tap.shift_dr(STATUS_LEN, 0, ir=IR_STATUS)
        return StatusSnapshot(word)


class StatusSnapshot:
    def __init__(self, word):
        self.word = word
        self.ctrl_done = word & 0xFF
        self.ctrl_pass = (word >> 8) & 0xFF
        self.ctrl_busy = (word >> 16) & 0xFF
        self.active = (word >> 24) & 1
        self.stopped = (word >> 25) & 1
        self.aborted = (word >> 26) & 1
        self.bridge = RegStatus((word >> 28) & 3)
        self.valid = (word >> 31) & 1

    def __repr__(self):
        return (
            f"StatusSnapshot(done={self.ctrl_done:02x} pass={self.ctrl_pass:02x} "
            f"busy={self.ctrl_busy:02x} active={self.active} stopped={self.stopped} "
            f"aborted={self.aborted} bridge={self.bridge.name} valid={self.valid})"
        )
