import logging

from .log import LogEntry

CTRL_MAX = 8


class Scoreboard:
    """Compares what the design reported with the model's prediction and collects every
    difference before the test fails."""

    def __init__(self, name="scoreboard", max_report=20):
        self.log = logging.getLogger(f"gmb.{name}")
        self.errors = []
        self.max_report = max_report
        self.compared = 0

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= self.max_report:
            self.log.error(text)

    def check_equal(self, what, seen, expected):
        if seen != expected:
            shown = (lambda v: f"{v:#x}") if isinstance(seen, int) and isinstance(expected, int) else repr
            self.error(f"{what}: expected {shown(expected)}, seen {shown(seen)}")

    def compare_log(self, ctrl, seen, expected):
        expected = [LogEntry.coerce(e) for e in expected]
        for index in range(max(len(seen), len(expected))):
            if index >= len(seen):
                self.error(f"log {ctrl} entry {index}: missing, expected {expected[index]}")
                continue
            if index >= len(expected):
                self.error(f"log {ctrl} entry {index}: unexpected {seen[index]}")
                continue
            self.compared += 1
            differences = seen[index].diff(expected[index])
            if differences:
                self.error(f"log {ctrl} entry {index}: " + "; ".join(differences))
        if len(seen) != len(expected):
            self.error(f"log {ctrl}: {len(seen)} entries, expected {len(expected)}")

    def compare_result(self, result, seen):
        """seen holds logs, macro_done, macro_fail, ctrl_done, ctrl_pass and run_cycles."""
        for ctrl in range(CTRL_MAX):
            if ctrl in seen["logs"]:
                self.compare_log(ctrl, seen["logs"][ctrl], result.logs[ctrl])
        self.check_equal("MACRO_DONE", seen["macro_done"], result.macro_done_words())
        self.check_equal("MACRO_FAIL", seen["macro_fail"], result.macro_fail_words())
        self.check_equal("ctrl_done", seen["ctrl_done"], result.ctrl_done_bits())
        self.check_equal("ctrl_pass", seen["ctrl_pass"], result.ctrl_pass_bits())
        self.check_equal("RUN_CYCLES", seen["run_cycles"], result.run_cycles)

    def finish(self):
        if self.errors:
            more = len(self.errors) - self.max_report
            tail = f" ({more} more not shown)" if more > 0 else ""
            raise AssertionError(f"{len(self.errors)} mismatches{tail}; first: {self.errors[0]}")
