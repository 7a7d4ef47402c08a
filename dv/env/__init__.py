from .bench import Bench
from .faults import Fault, FaultKind
from .log import LogEntry
from .regs import Reg, RegError, RegStatus

__all__ = ["Bench", "Fault", "FaultKind", "LogEntry", "Reg", "RegError", "RegStatus"]
