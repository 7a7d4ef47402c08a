from model.log import LogEntry

from .regs import IR_LOG, Reg, RegStatus

LOG_TDR_LEN = 247


class LogDrain:
    """Drains controller logs through the LOG TDR or the LOG_HEAD and LOG_POP registers."""

    def __init__(self, reg, table):
        self.reg = reg
        self.table = table
        self.selected = None
        # tck cycles in Run-Test/Idle after a popping scan, so that the next capture finds the
        # pop done rather than BUSY, which would cost a whole scan
        self.pop_settle = 20

    async def _select(self, ctrl):
        await self.reg.tap.shift_dr(LOG_TDR_LEN, ctrl & 7, ir=IR_LOG)
        self.selected = ctrl

    async def tdr_scan(self, ctrl, pop):
        """One LOG scan: returns (status, valid, entry) of the capture. POP is shifted in only
        when the capture holds a valid entry and the bridge is not busy."""

        def hook(index, captured):
            if index == 3:
                valid = (captured >> 2) & 1
                status = captured & 3
                return int(pop and valid == 1 and status != RegStatus.BUSY)
            return None

        captured = await self.reg.tap.shift_dr(LOG_TDR_LEN, ctrl & 7, hook=hook, ir=IR_LOG)
        status = RegStatus(captured & 3)
        valid = (captured >> 2) & 1
        entry = LogEntry.unpack(captured >> 3) if valid else None
        return status, valid, entry

    async def drain_tdr(self, ctrl, limit=None, busy_limit=64):
        """Shift out and pop entries of one controller until its log reads empty."""
        entries = []
        await self._select(ctrl)
        busy = 0
        while limit is None or len(entries) < limit:
            status, valid, entry = await self.tdr_scan(ctrl, pop=True)
            if status == RegStatus.BUSY:
                busy += 1
                if busy > busy_limit:
                    raise RuntimeError(f"LOG TDR of controller {ctrl} BUSY {busy} scans in a row")
                continue
            busy = 0
            if not valid:
                break
            if self.table[entry.macro]["ctrl"] != ctrl:
                raise RuntimeError(f"LOG TDR of controller {ctrl} gave an entry of macro {entry.macro}")
            entries.append(entry)
            if self.pop_settle:
                await self.reg.tap.idle(self.pop_settle)
        return entries

    async def head_regs(self, ctrl):
        await self.reg.write(Reg.LOG_SEL, ctrl)
        words = [await self.reg.read(Reg.LOG_HEAD0 + 4 * i) for i in range(8)]
        return words

    async def drain_regs(self, ctrl, limit=None):
        entries = []
        await self.reg.write(Reg.LOG_SEL, ctrl)
        while limit is None or len(entries) < limit:
            words = [await self.reg.read(Reg.LOG_HEAD0 + 4 * i) for i in range(8)]
            if not words[0] & 1:
                if any(words):
                    raise RuntimeError(f"empty LOG_HEAD of controller {ctrl} reads {words}")
                break
            entries.append(LogEntry.from_head_words(words))
            await self.reg.write(Reg.LOG_POP, 0)
        return entries
