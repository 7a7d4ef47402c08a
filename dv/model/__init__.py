from .background import Backgrounds, background_word
from .lane import Access, Fail, LanePlan
from .log import LOG_BITS, LogEntry
from .memory import Fault, FaultKind, MacroMemory, Repair, UndefinedRead
from .program import (
    ALGO_MARCH_CM,
    ALGO_MARCH_X,
    ALGO_PROG,
    MARCH_CM,
    MARCH_CM_WORDS,
    MARCH_X,
    MARCH_X_WORDS,
    Element,
    Operation,
    decode_program,
    encode_program,
    parse_program,
    program_for,
    walk_passes,
)
from .repair import RepairPlan, SpareState, analyze, failing_cells, find_repair, uncovered_cells
from .run import MacroSetup, RunResult, RunSettings, run
from .schedule import LaneTiming, schedule
from .table import MacroConfig, Scramble, Table

__all__ = [
    "Access",
    "analyze",
    "ALGO_MARCH_CM",
    "ALGO_MARCH_X",
    "ALGO_PROG",
    "Backgrounds",
    "background_word",
    "decode_program",
    "Element",
    "encode_program",
    "Fail",
    "failing_cells",
    "Fault",
    "FaultKind",
    "find_repair",
    "LanePlan",
    "LaneTiming",
    "LOG_BITS",
    "LogEntry",
    "MacroConfig",
    "MacroMemory",
    "MacroSetup",
    "MARCH_CM",
    "MARCH_CM_WORDS",
    "MARCH_X",
    "MARCH_X_WORDS",
    "Operation",
    "parse_program",
    "program_for",
    "Repair",
    "RepairPlan",
    "run",
    "RunResult",
    "RunSettings",
    "schedule",
    "Scramble",
    "SpareState",
    "Table",
    "uncovered_cells",
    "UndefinedRead",
    "walk_passes",
]
