#!/usr/bin/env python3
"""Run the model's pytest tests and the cocotb suites of dv/tests/suites.yaml."""

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

import yaml

REPO = Path(__file__).resolve().parents[1]

SIMULATORS = ("poppy", "verilator")
DEFAULT_RTL_LIST = "rtl/gmb_top_prod.f"
DEFAULT_CHK_LIST = "rtl/gmb_chk.f"
UNIT_LIST = REPO / "dv" / "unit" / "units.yaml"
UNIT_TIMEOUT = 900
SUMMARY_RE = re.compile(r"\b(\d+) passed\b(?:, (\d+) failed)?")
FAILED_RE = re.compile(r"\b(\d+) failed\b")
DEFAULT_TB_LIST = "dv/tb/tb_prod.f"
DEFAULT_TIMEOUT = 900
COMPILE_TIMEOUT = 1800
MODEL_TIMEOUT = 600

SUITE_KEYS = {
    "name",
    "toplevel",
    "module",
    "table",
    "parameters",
    "defines",
    "filelist",
    "rtl_filelist",
    "chk_filelist",
    "seed",
    "plusargs",
    "timeout",
    "known_issue",
}
REQUIRED_KEYS = ("name", "toplevel", "module", "table", "seed")
NAME_RE = re.compile(r"[A-Za-z0-9_][A-Za-z0-9_.-]*")

# cocotb log lines that open a test, and simulator messages that fail the test in progress
RUNNING_RE = re.compile(r"\brunning (\S+) \(\d+/\d+\)")
SIM_ERROR_RE = {
    "poppy": re.compile(r"^(ERROR|FATAL)\b"),
    "verilator": re.compile(r"^(\[\d+\] )?%(Error|Fatal)\b"),
}


@dataclass
class Outcome:
    group: str
    test: str
    status: str  # pass, fail or skip
    detail: str = ""
    known_issue: str = ""


@dataclass
class Suite:
    name: str
    toplevel: str
    module: str
    table: str
    seed: int
    parameters: dict = field(default_factory=dict)
    defines: dict = field(default_factory=dict)
    filelist: str = DEFAULT_TB_LIST
    rtl_filelist: str = DEFAULT_RTL_LIST
    chk_filelist: str = DEFAULT_CHK_LIST
    plusargs: list = field(default_factory=list)
    timeout: int = DEFAULT_TIMEOUT
    known_issue: str = ""


class ConfigError(Exception):
    pass


def load_suites(path):
    if not path.is_file():
        raise ConfigError(f"{path}: no such file")
    try:
        data = yaml.safe_load(path.read_text())
    except yaml.YAMLError as error:
        raise ConfigError(f"{path}: {error}") from error
    if data is None:
        return []
    if not isinstance(data, dict) or set(data) - {"suites"}:
        raise ConfigError(f"{path}: the file holds one key, suites")
    entries = data.get("suites") or []
    if not isinstance(entries, list):
        raise ConfigError(f"{path}: suites must be a list")

    suites = []
    for index, entry in enumerate(entries):
        where = f"{path}: suite {index + 1}"
        if not isinstance(entry, dict):
            raise ConfigError(f"{where}: not a mapping")
        unknown = set(entry) - SUITE_KEYS
        if unknown:
            raise ConfigError(f"{where}: unknown keys {sorted(unknown)}")
        missing = [key for key in REQUIRED_KEYS if entry.get(key) in (None, "")]
        if missing:
            raise ConfigError(f"{where}: missing {missing}")
        if not NAME_RE.fullmatch(str(entry["name"])):
            raise ConfigError(f"{where}: bad name {entry['name']!r}")
        for key in ("parameters", "defines"):
            if not isinstance(entry.get(key, {}) or {}, dict):
                raise ConfigError(f"{where}: {key} must be a mapping")
        if not isinstance(entry.get("plusargs", []) or [], list):
            raise ConfigError(f"{where}: plusargs must be a list")
        if "known_issue" in entry and not str(entry["known_issue"] or "").strip():
            raise ConfigError(f"{where}: known_issue needs a reason")
        suite = Suite(
            name=str(entry["name"]),
            toplevel=str(entry["toplevel"]),
            module=str(entry["module"]),
            table=str(entry["table"]),
            seed=int(entry["seed"]),
            parameters=dict(entry.get("parameters") or {}),
            defines=dict(entry.get("defines") or {}),
            filelist=str(entry.get("filelist") or DEFAULT_TB_LIST),
            rtl_filelist=str(entry.get("rtl_filelist") or DEFAULT_RTL_LIST),
            chk_filelist=str(entry.get("chk_filelist", DEFAULT_CHK_LIST) or ""),
            plusargs=[str(arg) for arg in entry.get("plusargs") or []],
            timeout=int(entry.get("timeout") or DEFAULT_TIMEOUT),
            known_issue=str(entry.get("known_issue") or "").strip(),
        )
        if any(s.name == suite.name for s in suites):
            raise ConfigError(f"{where}: suite {suite.name} is listed twice")
        suites.append(suite)
    return suites


def table_package(table):
    if table == "full":
        return REPO / "rtl" / "cfg" / "gmb_table_full_pkg.sv"
    return REPO / "dv" / "tables" / f"gmb_table_{table}_pkg.sv"


def read_filelist(path, tokens, sources, seen_lists, relative_to_list=False):
    """Flatten a file list into tokens with absolute paths; sources are kept once."""
    path = path.resolve()
    if path in seen_lists:
        raise ConfigError(f"{path}: file list includes itself")
    if not path.is_file():
        raise ConfigError(f"{path}: no such file list")
    seen_lists = seen_lists | {path}
    base = path.parent if relative_to_list else REPO

    words = []
    for line in path.read_text().splitlines():
        line = re.sub(r"(^|\s)(//|#).*$", "", line)
        words += shlex.split(line)

    def absolute(name):
        return str((base / os.path.expandvars(name)).resolve())

    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = Path(absolute(words[index + 1]))
            read_filelist(nested, tokens, sources, seen_lists, word == "-F")
            index += 2
            continue
        if word in ("-v", "-y", "-I"):
            tokens += [word, absolute(words[index + 1])]
            index += 2
            continue
        if word.startswith("+incdir+"):
            folders = [absolute(name) for name in word[len("+incdir+") :].split("+") if name]
            tokens.append("+incdir+" + "+".join(folders))
        elif word.startswith(("+", "-")):
            tokens.append(word)
        else:
            source = absolute(word)
            if not Path(source).is_file():
                raise ConfigError(f"{path}: {word}: no such source")
            if source not in sources:
                sources.add(source)
                tokens.append(source)
        index += 1


def define_args(name, value):
    return f"+define+{name}" if value is None else f"+define+{name}={value}"


def cocotb_config(*args):
    result = subprocess.run(
        [sys.executable, "-m", "cocotb_tools.config", *args],
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.strip()


def run_command(command, cwd, env, log_path, timeout):
    """Run with a wall-clock limit; the whole process group goes at the limit."""
    with open(log_path, "w") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(
            command,
            cwd=cwd,
            env=env,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            for sig in (signal.SIGTERM, signal.SIGKILL):
                try:
                    os.killpg(process.pid, sig)
                except ProcessLookupError:
                    break
                try:
                    process.wait(timeout=10)
                    break
                except subprocess.TimeoutExpired:
                    continue
            log.write(f"\nrun_tests: killed after {timeout} s\n")
            return None, True


def parse_junit(path):
    """Outcomes of a JUnit XML file as (name, status, detail); raises on a bad file."""
    root = ET.parse(path).getroot()
    results = []
    for case in root.iter("testcase"):
        name = case.get("name") or "?"
        classname = case.get("classname") or ""
        full = f"{classname}.{name}" if classname else name
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            message = (failure.get("message") or failure.get("type") or "failed").splitlines()
            results.append((full, "fail", message[0] if message else "failed"))
        elif case.find("skipped") is not None:
            results.append((full, "skip", ""))
        else:
            results.append((full, "pass", ""))
    return results


def simulator_errors(log_path, simulator):
    """Simulator error lines, each with the cocotb test that was running then."""
    pattern = SIM_ERROR_RE[simulator]
    errors = []
    current = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = RUNNING_RE.search(line)
            if match:
                current = match.group(1)
                continue
            if pattern.match(line):
                errors.append((current, line.strip()))
    return errors


class Runner:
    def __init__(self, args):
        self.args = args
        self.simulator = args.sim or "poppy"
        self.build = (REPO / args.build_dir).resolve()
        self.jobs = max(1, args.jobs or len(os.sched_getaffinity(0)))
        self.threads = 1

    # suites

    def suite_dir(self, suite):
        if self.simulator == "poppy":
            return self.build / "sim" / suite.name
        return self.build / f"sim-{self.simulator}" / suite.name

    def compile_tokens(self, suite):
        tokens, sources = [], set()
        read_filelist(REPO / suite.rtl_filelist, tokens, sources, frozenset())
        if suite.chk_filelist:
            read_filelist(REPO / suite.chk_filelist, tokens, sources, frozenset())
        package = table_package(suite.table)
        if not package.is_file():
            raise ConfigError(f"table {suite.table}: {package.relative_to(REPO)} is missing")
        if str(package.resolve()) not in sources:
            sources.add(str(package.resolve()))
            tokens.append(str(package.resolve()))
        read_filelist(REPO / suite.filelist, tokens, sources, frozenset())
        tokens.append(define_args("GMB_TABLE_PKG", f"gmb_table_{suite.table}_pkg"))
        for name, value in suite.defines.items():
            tokens.append(define_args(name, value))
        return tokens

    def environment(self, suite, results):
        env = dict(os.environ)
        python_path = [str(REPO), str(REPO / "dv" / "tests")]
        if env.get("PYTHONPATH"):
            python_path.append(env["PYTHONPATH"])
        env.update(
            COCOTB_TEST_MODULES=suite.module,
            COCOTB_TOPLEVEL=suite.toplevel,
            COCOTB_RANDOM_SEED=str(self.seed(suite)),
            COCOTB_RESULTS_FILE=str(results),
            COCOTB_ANSI_OUTPUT="0",
            PYGPI_PYTHON_BIN=cocotb_config("--python-bin"),
            GPI_USERS=cocotb_config("--libpython") + ";" + cocotb_config("--pygpi-entry-point"),
            PYTHONPATH=os.pathsep.join(python_path),
            PYTHONDONTWRITEBYTECODE="1",
            GMB_TABLE=suite.table,
        )
        env.pop("COCOTB_TESTCASE", None)
        env.pop("COCOTB_TEST_FILTER", None)
        if self.args.testcase:
            name = re.escape(self.args.testcase)
            env["COCOTB_TEST_FILTER"] = rf"^{re.escape(suite.module)}\.{name}(/.*)?$"
        return env

    def seed(self, suite):
        return self.args.seed if self.args.seed is not None else suite.seed

    def poppy_commands(self, suite, folder):
        command = ["poppy", "sim", "-f", str(folder / "files.f"), "--top", suite.toplevel]
        command += ["--seed", str(self.seed(suite)), "--timescale", "1ns/1ps"]
        command += ["--threads", str(self.threads)]
        command += ["-vpi", cocotb_config("--lib-name-path", "vpi", "icarus")]
        for name, value in suite.parameters.items():
            command += ["-G", f"{name}={value}"]
        command += suite.plusargs
        return [], command

    def verilator_commands(self, suite, folder):
        lib_dir = cocotb_config("--lib-dir")
        main = Path(cocotb_config("--share")) / "lib" / "verilator" / "verilator.cpp"
        objects = folder / "obj"
        build = ["verilator", "--cc", "--exe", "--build", "-j", str(self.threads)]
        build += ["-Mdir", str(objects), "--top-module", suite.toplevel]
        build += ["--timing", "--assert", "--timescale", "1ns/1ps"]
        build += ["--x-assign", "unique", "--x-initial", "unique"]
        # the SRAM model's loops over its 16 fault slots unroll into a 100 MB source at the default
        build += ["--unroll-count", "8"]
        build += ["--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", "Vtop"]
        build += ["-LDFLAGS", f"-Wl,-rpath,{lib_dir} -L{lib_dir} -lcocotbvpi_verilator"]
        # lint has its own target; here warnings must not stop the build
        build += ["-Wno-fatal", "-Wno-lint", "-Wno-style"]
        build += ["-f", str(folder / "files.f"), str(main)]
        for name, value in suite.parameters.items():
            build.append(f"-G{name}={value}")
        run = [str(objects / "Vtop"), f"+verilator+seed+{self.seed(suite)}"]
        # go on after a failed assertion, as the simulator does, so that later tests still run
        run += ["+verilator+rand+reset+2", "+verilator+error+limit+1000000"] + suite.plusargs
        return build, run

    def run_suite(self, suite):
        folder = self.suite_dir(suite)
        results = folder / "results.xml"
        flag = suite.known_issue
        group = suite.name

        def failed(detail):
            return [Outcome(group, "(suite)", "fail", detail, flag)]

        try:
            folder.mkdir(parents=True, exist_ok=True)
            for stale in ("results.xml", "sim.log", "compile.log", "files.f"):
                (folder / stale).unlink(missing_ok=True)
            (folder / "files.f").write_text("\n".join(self.compile_tokens(suite)) + "\n")
            env = self.environment(suite, results)
            if self.simulator == "poppy":
                build, run = self.poppy_commands(suite, folder)
            else:
                build, run = self.verilator_commands(suite, folder)
        except (ConfigError, subprocess.CalledProcessError, OSError) as error:
            return failed(f"set-up: {error}")

        if build:
            code, timed_out = run_command(
                build, folder, env, folder / "compile.log", COMPILE_TIMEOUT
            )
            if timed_out:
                return failed(f"compile timed out after {COMPILE_TIMEOUT} s")
            if code != 0:
                return failed(f"compile exit code {code}, see {rel(folder / 'compile.log')}")

        log = folder / "sim.log"
        code, timed_out = run_command(run, folder, env, log, suite.timeout)
        if timed_out:
            return failed(f"timed out after {suite.timeout} s, see {rel(log)}")

        try:
            cases = parse_junit(results)
        except (OSError, ET.ParseError) as error:
            reason = "missing" if not results.exists() else f"unparsable ({error})"
            return failed(f"results file {reason}, simulator exit code {code}, see {rel(log)}")
        if not cases:
            return failed(f"results file lists no test, see {rel(log)}")

        outcomes = {name: Outcome(group, name, status, detail, flag) for name, status, detail in cases}
        stray = []
        for test, line in simulator_errors(log, self.simulator):
            if test in outcomes:
                if outcomes[test].status != "fail":
                    outcomes[test].status = "fail"
                    outcomes[test].detail = f"simulator: {line}"
            else:
                stray.append(line)
        extra = []
        if stray:
            extra.append(Outcome(group, "(simulator)", "fail", stray[0], flag))
        elif code != 0 and all(o.status != "fail" for o in outcomes.values()):
            extra.append(Outcome(group, "(simulator)", "fail", f"exit code {code}", flag))
        return list(outcomes.values()) + extra

    # pytest of the reference model

    def run_model_tests(self):
        folder = REPO / "dv" / "model"
        tests = [p for p in folder.rglob("*.py") if re.fullmatch(r"test_.*\.py|.*_test\.py", p.name)]
        if not tests:
            print("model: dv/model has no pytest tests, none run")
            return []
        out = self.build / "test" / "model"
        out.mkdir(parents=True, exist_ok=True)
        results = out / "results.xml"
        results.unlink(missing_ok=True)
        command = [sys.executable, "-m", "pytest", "dv/model", "-q", "-p", "no:cacheprovider"]
        command += [f"--junitxml={results}"]
        env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
        code, timed_out = run_command(command, REPO, env, out / "pytest.log", MODEL_TIMEOUT)
        if timed_out:
            return [Outcome("model", "(pytest)", "fail", f"timed out after {MODEL_TIMEOUT} s")]
        try:
            cases = parse_junit(results)
        except (OSError, ET.ParseError):
            return [Outcome("model", "(pytest)", "fail", f"no results, pytest exit code {code}")]
        outcomes = [Outcome("model", name, status, detail) for name, status, detail in cases]
        if not outcomes:
            outcomes.append(Outcome("model", "(pytest)", "fail", f"no test collected, exit code {code}"))
        elif code not in (0, 1):
            outcomes.append(Outcome("model", "(pytest)", "fail", f"pytest exit code {code}"))
        return outcomes

    # unit benches of dv/unit/units.yaml, each a command that prints its own counts

    def run_unit(self, unit):
        name = unit["name"]
        out = self.build / "test" / name
        out.mkdir(parents=True, exist_ok=True)
        env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1", REPO=str(REPO))
        timeout = int(unit.get("timeout", UNIT_TIMEOUT))
        log = out / "unit.log"
        code, timed_out = run_command(["bash", "-c", unit["command"]], REPO, env, log, timeout)
        if timed_out:
            return [Outcome(name, "(unit bench)", "fail", f"timed out after {timeout} s")]
        text = log.read_text(errors="replace") if log.exists() else ""
        passed = failed = None
        for line in text.splitlines():
            match = SUMMARY_RE.search(line)
            if match:
                passed = int(match.group(1))
                extra = FAILED_RE.search(line)
                failed = int(extra.group(1)) if extra else 0
        if passed is None:
            return [Outcome(name, "(unit bench)", "fail", f"no count line, exit code {code}")]
        outcomes = [Outcome(name, f"case {index + 1}", "pass") for index in range(passed)]
        outcomes += [Outcome(name, f"failed case {index + 1}", "fail", f"see {rel(log)}")
                     for index in range(failed)]
        if code != 0 and failed == 0:
            outcomes.append(Outcome(name, "(unit bench)", "fail", f"exit code {code}"))
        if not outcomes:
            outcomes.append(Outcome(name, "(unit bench)", "fail", "no case ran"))
        return outcomes

    # all of it

    def run(self, suites, with_model, units=()):
        tasks = [("model", None)] if with_model else []
        tasks += [("unit", unit) for unit in units]
        # longest first, so that the longest suite does not start last
        tasks += [("suite", suite) for suite in sorted(suites, key=lambda s: -s.timeout)]
        workers = max(1, min(self.jobs, len(tasks)))
        self.threads = max(1, self.jobs // workers)
        started = time.monotonic()
        outcomes = []

        def task(item):
            kind, suite = item
            begin = time.monotonic()
            if kind == "model":
                result = self.run_model_tests()
            elif kind == "unit":
                result = self.run_unit(suite)
                suite = None
            else:
                result = self.run_suite(suite)
            report(result, time.monotonic() - begin, suite)
            return result

        with ThreadPoolExecutor(max_workers=workers) as pool:
            for result in pool.map(task, tasks):
                outcomes += result
        return outcomes, time.monotonic() - started


def rel(path):
    try:
        return str(Path(path).relative_to(REPO))
    except ValueError:
        return str(path)


def report(outcomes, seconds, suite):
    if not outcomes:
        return
    lines = []
    for outcome in outcomes:
        label = {"pass": "PASS", "fail": "FAIL", "skip": "SKIP"}[outcome.status]
        if outcome.known_issue and outcome.status == "fail":
            label = "FAIL (known issue)"
        text = f"{label:18} {outcome.group}: {outcome.test}"
        if outcome.detail:
            detail = outcome.detail if len(outcome.detail) <= 160 else outcome.detail[:157] + "..."
            text += f": {detail}"
        lines.append(text)
    head = f"{outcomes[0].group}: {len(outcomes)} results in {seconds:.0f} s"
    if suite is not None and suite.known_issue:
        head += f" (known issue: {suite.known_issue})"
    print("\n".join([head] + lines), flush=True)


def summarise(outcomes, seconds):
    passed = sum(o.status == "pass" for o in outcomes)
    skipped = sum(o.status == "skip" for o in outcomes)
    failed = sum(o.status == "fail" and not o.known_issue for o in outcomes)
    known = sum(o.status == "fail" and bool(o.known_issue) for o in outcomes)
    flagged = {o.group for o in outcomes if o.known_issue}
    for group in sorted(flagged):
        if not any(o.group == group and o.status == "fail" for o in outcomes):
            print(f"note: suite {group} is flagged as a known issue but passes")
    print(f"run time {seconds:.0f} s")
    lines = [f"known issues: {known} failed"]
    final = f"{passed} passed, {failed} failed"
    if skipped:
        final += f", {skipped} skipped"
    lines.append(final)
    return lines, passed + failed + known + skipped, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suites", type=Path, default=REPO / "dv" / "tests" / "suites.yaml")
    parser.add_argument("--suite", action="append", help="run only this suite (repeatable)")
    parser.add_argument("--testcase", help="run only this test of the suite")
    parser.add_argument("--sim", choices=SIMULATORS, help="simulator (default: poppy)")
    parser.add_argument("--seed", type=int, help="seed for every suite in place of its own")
    parser.add_argument("--build-dir", type=Path, default=Path("build"),
                        help="folder for builds and logs, relative to the repository (default: build)")
    parser.add_argument("--jobs", type=int, help="parallel runs (default: nproc)")
    parser.add_argument("--model", action="store_true", help="also run pytest on dv/model")
    parser.add_argument("--units", action="store_true", help="also run the unit benches of dv/unit")
    parser.add_argument("--summary", type=Path, help="write the closing lines here too")
    args = parser.parse_args()

    if args.testcase and len(args.suite or []) != 1:
        parser.error("--testcase needs exactly one --suite")
    tool = args.sim or "poppy"
    if shutil.which(tool) is None:
        print(f"run_tests: {tool} is not on PATH")
        print("0 passed, 1 failed")
        return 1

    try:
        suites = load_suites(args.suites)
        if args.suite:
            names = {s.name for s in suites}
            unknown = [name for name in args.suite if name not in names]
            if unknown:
                raise ConfigError(f"no suite named {', '.join(unknown)} in {rel(args.suites)}")
            suites = [s for s in suites if s.name in args.suite]
    except ConfigError as error:
        print(f"run_tests: {error}")
        lines = ["known issues: 0 failed", "0 passed, 1 failed"]
        print("\n".join(lines))
        if args.summary:
            args.summary.parent.mkdir(parents=True, exist_ok=True)
            args.summary.write_text("\n".join(lines) + "\n")
        return 1

    if not suites:
        print(f"run_tests: {rel(args.suites)} lists no suite")
    units = []
    if args.units:
        units = yaml.safe_load(UNIT_LIST.read_text()).get("units") or []
    outcomes, seconds = Runner(args).run(suites, args.model, units)
    lines, ran, failed = summarise(outcomes, seconds)
    if ran == 0:
        print("run_tests: no test ran, which fails the run")
    print("\n".join(lines))
    if args.summary:
        args.summary.parent.mkdir(parents=True, exist_ok=True)
        args.summary.write_text("\n".join(lines) + "\n")
    return 1 if failed or ran == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
