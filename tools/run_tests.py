#!/usr/bin/env python3
"""Run the model's pytest tests, the unit benches and the cocotb suites of dv/tests/suites.yaml."""

import argparse
import functools
import hashlib
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

import yaml

REPO = Path(__file__).resolve().parents[1]
SUITE_LIST = REPO / "dv" / "tests" / "suites.yaml"
UNIT_LIST = REPO / "dv" / "unit" / "units.yaml"
SIMULATORS = ("poppy", "verilator")
COMPILE_TIMEOUT = 1800
MODEL_TIMEOUT = 600
LIST_TIMEOUT = 120
UNIT_TIMEOUT = 900
CXX_OPT = "-O1"

# wall seconds of each four-state run at two jobs, for the order of a fresh build folder;
# later runs go by <build>/test/times.json
EXPECTED_SECONDS = {
    "full": 1713, "powerup": 627, "unit_repair": 590, "unit_bira": 374, "march": 242,
    "unit_access": 235, "unit_online": 180, "bira": 166, "unit_diag_log": 146, "sched": 131,
    "log_stop": 124, "programs": 103, "cycles_long": 96, "faults": 93, "repair": 92,
    "run_control": 80, "online": 73, "unit_lane": 60, "tap_regs": 58, "cycles": 54, "resets": 44,
    "review": 34, "apb": 31, "unit_issue": 30, "functional": 16, "model": 6, "sram_model": 5,
    "repair_stall": 3,
}
# the same for the Verilator runs of make test, suites with coverage and unit benches, held to
# two cores, and for the runs that it did not reach, the older figures above
EXPECTED_SECONDS_VERILATOR = {
    "ecc": 918, "powerup": 764, "ctrl1_safety": 747, "two_port_powerup_l3": 578,
    "two_port_powerup_l0": 502, "two_port_powerup": 490, "unit_repair": 289, "ctrl1": 287,
    "two_port": 267, "two_port_l0": 261, "two_port_l3": 258, "march": 242, "unit_access": 235,
    "two_port_system_l3": 228, "two_port_cycles": 219, "two_port_system": 218, "unit_online": 180,
    "two_port_system_safety": 174, "two_port_system_safety_l0": 170, "unit_bira": 166, "bira": 166,
    "unit_diag_log": 146, "ecc_func_safety": 142, "ctrl3_safety": 141, "two_port_cycles_l0": 132,
    "sched": 131, "log_stop": 124, "two_port_cycles_l3": 117, "ecc_func": 111, "programs": 103,
    "two_port_stall": 102, "two_port_stall_l0": 96, "cycles_long": 96, "faults": 93, "repair": 92,
    "run_control": 80, "online": 73, "two_port_deep": 69, "two_port_deep_l0": 68,
    "two_port_deep_l3": 68, "unit_lane": 60, "tap_regs": 58, "cycles": 54, "resets": 44,
    "review": 34, "apb": 31, "unit_issue": 30, "functional": 16, "model": 6, "sram_model": 5,
    "repair_stall": 3,
}
TIMES_FILE = Path("test") / "times.json"
# what a linked model's obj folder holds that no run reads: precompiled headers, objects,
# archives, generated sources and dependency files
BUILD_ONLY_SUFFIXES = {".gch", ".o", ".a", ".cpp", ".h", ".d"}

SUITE_DEFAULTS = {
    "parameters": {},
    "defines": {},
    "filelist": "dv/tb/tb_prod.f",
    "rtl_filelist": "rtl/gmb_top_prod.f",
    "chk_filelist": "rtl/gmb_chk.f",
    "plusargs": [],
    "timeout": 900,
    "known_issue": "",
    "known_issue_tests": {},
}
REQUIRED_KEYS = ("name", "toplevel", "module", "table", "seed")
NAME_RE = re.compile(r"[A-Za-z0-9_][A-Za-z0-9_.-]*")

# count line of a unit bench
SUMMARY_RE = re.compile(r"\b(\d+) passed\b")
FAILED_RE = re.compile(r"\b(\d+) failed\b")

# cocotb lines that open or skip a test, and simulator messages that fail the test in progress
RUNNING_RE = re.compile(r"\brunning (\S+) \(\d+/\d+\)")
SKIPPING_RE = re.compile(r"\bskipping (\S+): (.*)")
SIM_ERROR_RE = {
    "poppy": re.compile(r"^(ERROR|FATAL)\b"),
    "verilator": re.compile(r"^(\[\d+\] )?%(Error|Fatal)\b"),
}


class ConfigError(Exception):
    pass


@dataclass
class Outcome:
    group: str
    test: str
    status: str  # pass, fail or skip
    detail: str = ""
    known_issue: str = ""


class Suite:
    def __init__(self, entry):
        values = dict(SUITE_DEFAULTS, **{key: value for key, value in entry.items() if value is not None})
        self.__dict__.update(values)
        self.name = str(self.name)
        self.seed = int(self.seed)
        self.timeout = int(self.timeout)
        self.known_issue = str(self.known_issue).strip()


def load_suites(path=SUITE_LIST):
    try:
        entries = (yaml.safe_load(path.read_text()) or {}).get("suites") or []
    except (OSError, yaml.YAMLError, AttributeError) as error:
        raise ConfigError(f"{rel(path)}: {error}") from error
    suites = []
    for index, entry in enumerate(entries):
        where = f"{rel(path)}: suite {index + 1}"
        if not isinstance(entry, dict):
            raise ConfigError(f"{where}: not a mapping")
        unknown = set(entry) - set(SUITE_DEFAULTS) - set(REQUIRED_KEYS)
        missing = [key for key in REQUIRED_KEYS if entry.get(key) in (None, "")]
        if unknown or missing:
            raise ConfigError(f"{where}: unknown keys {sorted(unknown)}, missing {missing}")
        if not NAME_RE.fullmatch(str(entry["name"])):
            raise ConfigError(f"{where}: bad name {entry['name']!r}")
        if "known_issue" in entry and not str(entry["known_issue"] or "").strip():
            raise ConfigError(f"{where}: known_issue needs a reason")
        tests = entry.get("known_issue_tests") or {}
        if not isinstance(tests, dict) or not all(str(reason or "").strip() for reason in tests.values()):
            raise ConfigError(f"{where}: known_issue_tests maps each test name to its reason")
        suite = Suite(entry)
        if not isinstance(suite.parameters, dict) or not isinstance(suite.defines, dict):
            raise ConfigError(f"{where}: parameters and defines must be mappings")
        if any(other.name == suite.name for other in suites):
            raise ConfigError(f"{where}: suite {suite.name} is listed twice")
        suites.append(suite)
    return suites


# the names that cocotb's discovery registers from each module, printed as JSON
LIST_TESTS = """
import importlib, json, sys
from cocotb.regression import Test, TestGenerator
names = {}
for module in sys.argv[1:]:
    found = names[module] = []
    for value in vars(importlib.import_module(module)).values():
        if isinstance(value, Test):
            found.append(value.name)
        elif isinstance(value, TestGenerator):
            found += [test.name for test in value.generate_tests()]
print(json.dumps(names))
"""


def module_tests(modules):
    """{module: test names} of the cocotb test modules, as cocotb finds them without a filter."""
    if not modules:
        return {}
    what = f"cannot list the tests of {', '.join(sorted(modules))}"
    env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
    env["PYTHONPATH"] = os.pathsep.join(filter(None, (str(REPO), str(REPO / "dv" / "tests"),
                                                      env.get("PYTHONPATH"))))
    try:
        command = [cocotb_config("--python-bin"), "-c", LIST_TESTS, *sorted(modules)]
        done = subprocess.run(command, cwd=REPO, env=env, capture_output=True, text=True, timeout=LIST_TIMEOUT)
        # a module may print on import, so only the last line is the list
        names = json.loads((done.stdout.strip().splitlines() or [""])[-1]) if done.returncode == 0 else None
    except (OSError, subprocess.SubprocessError, ValueError) as error:
        raise ConfigError(f"{what}: {error}") from error
    if not isinstance(names, dict):
        last = (done.stderr.strip().splitlines() or [f"exit code {done.returncode}"])[-1]
        raise ConfigError(f"{what}: {last}")
    return names


def check_known_issue_tests(suites):
    """Every name under known_issue_tests, in every suite of the file, must be a test of its
    suite's module. The names come from the module rather than from a results file, so that
    neither --suite nor --testcase can hide a stale one."""
    flagged = [suite for suite in suites if suite.known_issue_tests]
    tests = module_tests({suite.module for suite in flagged})
    problems = []
    for suite in flagged:
        for name in suite.known_issue_tests:
            if str(name) not in tests.get(suite.module, []):
                problems.append(f"suite {suite.name}: known_issue_tests names {name}, "
                                f"which is no test of {suite.module}")
    if problems:
        raise ConfigError(f"{rel(SUITE_LIST)}: " + f"\n{rel(SUITE_LIST)}: ".join(problems))


def read_filelist(path, tokens, sources, seen=frozenset()):
    """Flatten a file list into tokens with absolute paths; each source is kept once."""
    path = path.resolve()
    if path in seen or not path.is_file():
        raise ConfigError(f"{rel(path)}: missing or included in itself")
    words = []
    for line in path.read_text().splitlines():
        words += shlex.split(re.sub(r"(^|\s)(//|#).*$", "", line))

    def absolute(name):
        return (REPO / os.path.expandvars(name)).resolve()

    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            read_filelist(absolute(words[index + 1]), tokens, sources, seen | {path})
            index += 1
        elif word in ("-v", "-y", "-I"):
            tokens += [word, str(absolute(words[index + 1]))]
            index += 1
        elif word.startswith("+incdir+"):
            tokens.append("+incdir+" + "+".join(str(absolute(name)) for name in word[8:].split("+") if name))
        elif word.startswith(("+", "-")):
            tokens.append(word)
        else:
            source = absolute(word)
            if not source.is_file():
                raise ConfigError(f"{rel(path)}: {word}: no such source")
            if source not in sources:
                sources.add(source)
                tokens.append(str(source))
        index += 1


def define(name, value):
    return f"+define+{name}" if value is None else f"+define+{name}={value}"


@functools.lru_cache(maxsize=None)
def cocotb_config(*args):
    command = [sys.executable, "-m", "cocotb_tools.config", *args]
    return subprocess.run(command, capture_output=True, text=True, check=True).stdout.strip()


def run_command(command, cwd, env, log_path, timeout, stop=None, usage=None):
    """Exit code, None when the wall-clock limit killed the process group, or what stop returned.
    usage, a dict, receives the CPU seconds of the process and the children it waited for."""
    with open(log_path, "w") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        deadline = time.monotonic() + timeout
        next_check = time.monotonic() + 2
        reason = None
        while reason is None:
            code = reap(process, usage)
            if code is not None:
                return code
            now = time.monotonic()
            if stop and now >= next_check:
                next_check = now + 2
                reason = stop()
            if reason is None and now >= deadline:
                break
            time.sleep(0.2)
        for sig in (signal.SIGTERM, signal.SIGKILL):
            try:
                os.killpg(process.pid, sig)
            except ProcessLookupError:
                break
            end = time.monotonic() + 10
            while time.monotonic() < end and reap(process, usage) is None:
                time.sleep(0.2)
            if process.returncode is not None:
                break
        if process.returncode is None:
            process.wait()
        log.write(f"\nrun_tests: {f'stopped at {reason}' if reason else f'killed after {timeout} s'}\n")
        return reason


def reap(process, usage):
    """Exit code of a finished process, else None; wait4 gives its CPU time, children included."""
    if process.returncode is not None:
        return process.returncode
    pid, status, rusage = os.wait4(process.pid, os.WNOHANG)
    if pid == 0:
        return None
    process.returncode = os.waitstatus_to_exitcode(status)
    if usage is not None:
        usage["cpu"] = usage.get("cpu", 0.0) + rusage.ru_utime + rusage.ru_stime
    return process.returncode


def parse_junit(path):
    """(name, status, detail) of each test case; raises on a missing or bad file."""
    results = []
    for case in ET.parse(path).getroot().iter("testcase"):
        name = ".".join(filter(None, (case.get("classname"), case.get("name") or "?")))
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            message = (failure.get("message") or failure.get("type") or "failed").splitlines() or ["failed"]
            results.append((name, "fail", message[0]))
        else:
            results.append((name, "skip" if case.find("skipped") is not None else "pass", ""))
    return results


def scan_log(log_path, simulator):
    """Simulator error lines with the cocotb test running then, and the reason of each skip."""
    errors, skips = [], {}
    current = None
    with open(log_path, errors="replace") as log:
        for line in log:
            if match := RUNNING_RE.search(line):
                current = match.group(1)
            elif match := SKIPPING_RE.search(line):
                skips[match.group(1)] = match.group(2).strip()
            elif SIM_ERROR_RE[simulator].match(line):
                errors.append((current, line.strip()))
    return errors, skips


class Runner:
    def __init__(self, args):
        self.args = args
        self.simulator = args.sim or "poppy"
        self.build = (REPO / args.build_dir).resolve()
        self.jobs = max(1, args.jobs or len(os.sched_getaffinity(0)))
        self.threads = 1

    # suites

    def sim_dir(self):
        folder = "sim" if self.simulator == "poppy" else f"sim-{self.simulator}"
        if self.args.coverage:
            folder += "-coverage"
        return self.build / folder

    def suite_dir(self, suite):
        return self.sim_dir() / suite.name

    def compile_tokens(self, suite):
        tokens, sources = [], set()
        read_filelist(REPO / suite.rtl_filelist, tokens, sources)
        if suite.chk_filelist:
            read_filelist(REPO / suite.chk_filelist, tokens, sources)
        package = REPO / "dv" / "tables" / f"gmb_table_{suite.table}_pkg.sv"
        if not package.is_file():
            package = REPO / "rtl" / "cfg" / f"gmb_table_{suite.table}_pkg.sv"
        if not package.is_file():
            raise ConfigError(f"table {suite.table}: {rel(package)} is missing")
        if package.resolve() not in sources:
            sources.add(package.resolve())
            tokens.append(str(package.resolve()))
        read_filelist(REPO / suite.filelist, tokens, sources)
        tokens.append(define("GMB_TABLE_PKG", f"gmb_table_{suite.table}_pkg"))
        tokens += [define(name, value) for name, value in suite.defines.items()]
        return tokens

    def seed(self, suite):
        return self.args.seed if self.args.seed is not None else suite.seed

    def environment(self, suite, results):
        env = dict(os.environ)
        # make hands COVERAGE=1 on, which cocotb would take as a request for Python coverage
        for name in ("COCOTB_TESTCASE", "COCOTB_TEST_FILTER", "COVERAGE"):
            env.pop(name, None)
        env.update(
            COCOTB_TEST_MODULES=suite.module,
            COCOTB_TOPLEVEL=suite.toplevel,
            COCOTB_RANDOM_SEED=str(self.seed(suite)),
            COCOTB_RESULTS_FILE=str(results),
            COCOTB_ANSI_OUTPUT="0",
            PYGPI_PYTHON_BIN=cocotb_config("--python-bin"),
            GPI_USERS=cocotb_config("--libpython") + ";" + cocotb_config("--pygpi-entry-point"),
            PYTHONPATH=os.pathsep.join(filter(None, (str(REPO), str(REPO / "dv" / "tests"),
                                                     env.get("PYTHONPATH")))),
            PYTHONDONTWRITEBYTECODE="1",
            PYTHONUNBUFFERED="1",
            GMB_TABLE=suite.table,
        )
        if self.args.testcase:
            names = "|".join(re.escape(name) for name in self.args.testcase.split(","))
            env["COCOTB_TEST_FILTER"] = rf"^{re.escape(suite.module)}\.({names})(/.*)?$"
        if self.args.fail_fast:
            env["COCOTB_MAX_FAILURES"] = "1"
        return env

    def poppy_commands(self, suite, folder):
        command = ["poppy", "sim", "-f", str(folder / "files.f"), "--top", suite.toplevel]
        command += ["--seed", str(self.seed(suite)), "--timescale", "1ns/1ps", "--threads", str(self.threads)]
        command += ["-vpi", cocotb_config("--lib-name-path", "vpi", "icarus")]
        for name, value in suite.parameters.items():
            command += ["-G", f"{name}={value}"]
        return [], command + suite.plusargs

    def build_key(self, suite):
        """What decides a Verilator model: suites that agree on all of it share one build."""
        return json.dumps([suite.toplevel, suite.table, suite.filelist, suite.rtl_filelist,
                           suite.chk_filelist, sorted((str(k), str(v)) for k, v in suite.defines.items()),
                           sorted((str(k), str(v)) for k, v in suite.parameters.items())])

    def build_dir(self, suite):
        digest = hashlib.sha1(self.build_key(suite).encode()).hexdigest()[:8]
        return self.sim_dir() / "builds" / f"{suite.toplevel}_{suite.table}_{digest}"

    def verilator_commands(self, suite, folder):
        lib_dir = cocotb_config("--lib-dir")
        main = Path(cocotb_config("--share")) / "lib" / "verilator" / "verilator.cpp"
        objects = folder / "obj"
        build = ["verilator", "--cc", "--exe", "-j", str(self.threads), "-Mdir", str(objects)]
        build += ["--top-module", suite.toplevel, "--prefix", "Vtop", "-o", "Vtop"]
        build += ["--timing", "--assert", "--timescale", "1ns/1ps"]
        build += ["--x-assign", "unique", "--x-initial", "unique"]
        # the SRAM model's loops over its 16 fault slots unroll into a 100 MB source at the default
        build += ["--unroll-count", "8"]
        # --public-flat-rw made every signal writable, which put the whole design into the
        # evaluation after each input change and ran about seven times slower
        build += ["--vpi", "--public-depth", "1", "--public-params"]
        # run-once code stays unoptimised: at -O1 one such file of the coverage build was
        # still compiling after 14 minutes
        build += ["-LDFLAGS", f"-Wl,-rpath,{lib_dir} -L{lib_dir} -lcocotbvpi_verilator"]
        if self.args.coverage:
            # line and branch points, and the cover groups that dv/tb binds under GMB_COVER
            build += ["--coverage-line", "--coverage-user", define("GMB_COVER", None)]
        # lint has its own target; here warnings must not stop the build
        build += ["-Wno-fatal", "-Wno-lint", "-Wno-style", "-f", str(folder / "files.f"), str(main)]
        build += [f"-G{name}={value}" for name, value in suite.parameters.items()]
        return build

    def verilator_run(self, suite, model):
        # every variable starts at ones: a derived active-low reset that started at 0 would never
        # fall, and the flops behind it would keep their start values
        run = [str(model), f"+verilator+seed+{self.seed(suite)}", "+verilator+rand+reset+1"]
        # go on after a failed assertion, as the four-state simulator does, so that later tests run
        run += ["+verilator+error+limit+1000000"] + suite.plusargs
        if self.args.coverage:
            run.append(f"+verilator+coverage+file+{self.suite_dir(suite) / 'coverage.dat'}")
        return run

    def shared_build(self, suite, env):
        """Build the suite's model once per configuration: (model path, None) or (None, failure)."""
        folder = self.build_dir(suite)
        key = str(folder)
        with self.build_lock:
            entry = self.builds.setdefault(key, {"lock": threading.Lock(), "suites": []})
            entry["suites"].append(suite.name)
        with entry["lock"]:
            if "result" not in entry:
                entry["result"] = self.compile_model(suite, folder, env, entry)
        return entry["result"]

    def compile_model(self, suite, folder, env, entry):
        log = folder / "compile.log"
        try:
            folder.mkdir(parents=True, exist_ok=True)
            (folder / "Vtop").unlink(missing_ok=True)
            (folder / "obj" / "Vtop").unlink(missing_ok=True)
            (folder / "files.f").write_text("\n".join(self.compile_tokens(suite)) + "\n")
            (folder / "key.json").write_text(self.build_key(suite) + "\n")
            command = self.verilator_commands(suite, folder)
        except (ConfigError, subprocess.CalledProcessError, OSError) as error:
            return None, f"set-up of the build: {error}"
        usage = {}
        begin = time.monotonic()
        problem = self.make_model(command, folder, env, usage)
        entry["wall"] = time.monotonic() - begin
        entry["cpu"] = usage.get("cpu", 0.0)
        entry["name"] = folder.name
        if problem:
            return None, problem
        prune_objects(folder / "obj")
        return folder / "obj" / "Vtop", None

    def make_model(self, command, folder, env, usage):
        """Verilate, then compile and link the model with the run-time library of its compile
        flags, built once in this build folder; None, or what failed."""
        log = folder / "compile.log"
        code = run_command(command, folder, env, log, COMPILE_TIMEOUT, usage=usage)
        if code == 0:
            make = ["make", "-C", str(folder / "obj"), "-f", "Vtop.mk"]
            try:
                runtime = self.runtime(make, folder, env, usage)
            except (OSError, subprocess.SubprocessError, RuntimeError) as error:
                return f"compile of the run-time library: {error}"
            log = folder / "make.log"
            command = [*make, "-j", str(self.threads), f"OPT_FAST={CXX_OPT}", "VM_GLOBAL_FAST=", "VM_GLOBAL_SLOW=",
                       "LIBS=" + " ".join(str(path) for path in runtime)]
            code = run_command(command, folder, env, log, COMPILE_TIMEOUT, usage=usage)
        if code is None:
            return f"compile timed out after {COMPILE_TIMEOUT} s, see {rel(log)}"
        if code != 0:
            return f"compile exit code {code}, see {rel(log)}"
        return None

    def runtime(self, make, folder, env, usage):
        """Object files of the simulator's run-time library for the model in folder. The library
        does not depend on the design, only on the commands that compile it, so every build
        whose commands match links one copy."""
        query = [*make, "--no-print-directory", "--eval", "runtime-objects: ; @echo $(VK_GLOBAL_OBJS)",
                 "runtime-objects"]
        names = subprocess.run(query, env=env, capture_output=True, text=True, check=True).stdout.split()
        if not names:
            raise RuntimeError(f"no run-time objects in {rel(folder / 'obj' / 'Vtop.mk')}")
        # the commands name the compiler, its flags and the library's sources, and the version
        # stands for the sources' text
        commands = subprocess.run([*make, "--no-print-directory", "-n", "-B", *names], env=env,
                                  capture_output=True, text=True, check=True).stdout
        version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout
        digest = hashlib.sha1((commands + version).encode()).hexdigest()[:12]
        shared = self.sim_dir() / "runtime" / digest
        with self.build_lock:
            lock = self.runtime_locks.setdefault(digest, threading.Lock())
        with lock:
            if not (shared / "done").exists():
                log = folder / "runtime.log"
                code = run_command([*make, "-j", str(self.threads), *names], folder, env, log, COMPILE_TIMEOUT,
                                   usage=usage)
                if code != 0:
                    raise RuntimeError(f"exit code {code}, see {rel(log)}")
                scratch = shared.with_name(digest + ".part")
                shutil.rmtree(scratch, ignore_errors=True)
                scratch.mkdir(parents=True)
                for name in names:
                    shutil.copy2(folder / "obj" / name, scratch / name)
                (scratch / "commands.txt").write_text(commands)
                (scratch / "done").write_text(" ".join(names) + "\n")
                shutil.rmtree(shared, ignore_errors=True)
                scratch.rename(shared)
        if (shared / "done").read_text().split() != names:
            raise RuntimeError(f"{rel(shared)} holds other objects than {' '.join(names)}")
        return [shared / name for name in names]

    def run_suite(self, suite):
        folder = self.suite_dir(suite)
        results = folder / "results.xml"
        group, flag = suite.name, suite.known_issue

        def failed(detail):
            return [Outcome(group, "(suite)", "fail", detail, flag)]

        try:
            folder.mkdir(parents=True, exist_ok=True)
            for stale in ("results.xml", "sim.log", "compile.log", "coverage.dat", "obj"):
                if (folder / stale).is_dir():
                    shutil.rmtree(folder / stale)
                    continue
                (folder / stale).unlink(missing_ok=True)
            (folder / "files.f").write_text("\n".join(self.compile_tokens(suite)) + "\n")
            env = self.environment(suite, results)
            build = None
            if self.simulator == "poppy":
                run = self.poppy_commands(suite, folder)[1]
        except (ConfigError, subprocess.CalledProcessError, OSError) as error:
            return failed(f"set-up: {error}")

        begin = built = time.monotonic()
        if self.simulator == "verilator":
            model, problem = self.shared_build(suite, env)
            if problem:
                return failed(problem)
            build = self.build_dir(suite).name
            run = self.verilator_run(suite, model)
            built = time.monotonic()

        log = folder / "sim.log"
        # the first simulator error and the test it fell in end the run
        stop = lambda: next(iter(scan_log(log, self.simulator)[0]), None)  # noqa: E731
        usage = {}
        code = run_command(run, folder, env, log, suite.timeout, stop if self.args.fail_fast else None,
                           usage=usage)
        self.times[suite.name] = (build, built - begin, time.monotonic() - built)
        self.run_cpu[suite.name] = (build, time.monotonic() - built, usage.get("cpu", 0.0))
        if code is None:
            return failed(f"timed out after {suite.timeout} s, see {rel(log)}")
        if isinstance(code, tuple):
            detail = f"simulator: {code[1]}, run stopped"
            return [Outcome(group, code[0] or "(simulator)", "fail", detail, flag)]
        try:
            cases = parse_junit(results)
        except (OSError, ET.ParseError) as error:
            reason = "missing" if not results.exists() else f"unparsable ({error})"
            return failed(f"results file {reason}, simulator exit code {code}, see {rel(log)}")
        if not cases:
            return failed(f"results file lists no test, see {rel(log)}")

        # the simulator exits 0 after a failed test, and cocotb passes a test during which the
        # simulator reported an error, so both the results file and the log are read
        errors, skips = scan_log(log, self.simulator)
        outcomes = {}
        for name, status, detail in cases:
            reason = flag or str(suite.known_issue_tests.get(name.rsplit(".", 1)[-1], "")).strip()
            outcomes[name] = Outcome(group, name, status, detail or skips.get(name, ""), reason)
            if reason and not flag and status == "pass":
                print(f"note: {group}: {name} is flagged as a known issue but passes")
        stray = []
        for test, line in errors:
            if test not in outcomes:
                stray.append(line)
            elif outcomes[test].status != "fail":
                outcomes[test].status = "fail"
                outcomes[test].detail = f"simulator: {line}"
        extra = []
        if stray:
            extra.append(Outcome(group, "(simulator)", "fail", stray[0], flag))
        elif code != 0 and all(o.status != "fail" for o in outcomes.values()):
            extra.append(Outcome(group, "(simulator)", "fail", f"exit code {code}", flag))
        return list(outcomes.values()) + extra

    def merge_coverage(self, suites, units):
        """Suites into coverage.dat and coverage.info, unit benches into units.dat, with the count
        of data files of each bench in units.txt."""
        out = self.build / "coverage"
        out.mkdir(parents=True, exist_ok=True)
        for stale in ("coverage.dat", "coverage.info", "units.dat", "units.txt"):
            (out / stale).unlink(missing_ok=True)
        failures = self.merge_units(units, out) if units else []
        if not suites:
            return failures
        data = [self.suite_dir(s) / "coverage.dat" for s in suites]
        missing = [s.name for s in suites if not (self.suite_dir(s) / "coverage.dat").exists()]
        data = [str(path) for path in data if path.exists()]
        if not data:
            return failures + [Outcome("coverage", "(merge)", "fail", "no suite wrote coverage.dat")]
        failures += [Outcome("coverage", name, "fail", "no coverage.dat") for name in missing]
        command = ["verilator_coverage", "--write", str(out / "coverage.dat")]
        command += ["--write-info", str(out / "coverage.info"), *data]
        code = run_command(command, REPO, None, out / "merge.log", MODEL_TIMEOUT)
        if code != 0:
            return [Outcome("coverage", "(merge)", "fail", f"exit code {code}, see {rel(out / 'merge.log')}")]
        print(f"coverage of {len(data)} suites in {rel(out / 'coverage.dat')}")
        return failures

    def merge_units(self, units, out):
        counts = {unit["name"]: sorted(self.unit_coverage_dir(unit).glob("*.dat")) for unit in units}
        (out / "units.txt").write_text("".join(f"{name} {len(files)}\n" for name, files in counts.items()))
        data = [str(path) for files in counts.values() for path in files]
        if not data:
            return [Outcome("coverage", "(units merge)", "fail", "no unit bench wrote coverage data")]
        command = ["verilator_coverage", "--write", str(out / "units.dat"), *data]
        code = run_command(command, REPO, None, out / "merge_units.log", MODEL_TIMEOUT)
        if code != 0:
            return [Outcome("coverage", "(units merge)", "fail",
                            f"exit code {code}, see {rel(out / 'merge_units.log')}")]
        print(f"coverage of {sum(bool(files) for files in counts.values())} unit benches "
              f"({len(data)} runs) in {rel(out / 'units.dat')}")
        return []

    # pytest of the reference model

    def run_model_tests(self):
        out = self.build / "test" / "model"
        out.mkdir(parents=True, exist_ok=True)
        results = out / "results.xml"
        results.unlink(missing_ok=True)
        command = [sys.executable, "-m", "pytest", "dv/model", "-q", "-p", "no:cacheprovider"]
        env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
        code = run_command(command + [f"--junitxml={results}"], REPO, env, out / "pytest.log", MODEL_TIMEOUT)
        if code is None:
            return [Outcome("model", "(pytest)", "fail", f"timed out after {MODEL_TIMEOUT} s")]
        try:
            outcomes = [Outcome("model", *case) for case in parse_junit(results)]
        except (OSError, ET.ParseError):
            return [Outcome("model", "(pytest)", "fail", f"no results, pytest exit code {code}")]
        if not outcomes or code not in (0, 1):
            outcomes.append(Outcome("model", "(pytest)", "fail", f"pytest exit code {code}"))
        return outcomes

    # unit benches of dv/unit/units.yaml, each a command that prints its own counts

    def unit_coverage_dir(self, unit):
        return self.build / "coverage" / "units" / unit["name"]

    def run_unit(self, unit):
        name = unit["name"]
        out = self.build / "test" / name
        out.mkdir(parents=True, exist_ok=True)
        env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1", REPO=str(REPO))
        env.pop("COVERAGE", None)
        data = self.unit_coverage_dir(unit)
        if self.args.coverage:
            # the bench builds with line and branch points and writes one file a run into data
            shutil.rmtree(data, ignore_errors=True)
            data.mkdir(parents=True)
            env["GMB_COVERAGE_DIR"] = str(data)
        timeout = int(unit.get("timeout", UNIT_TIMEOUT))
        log = out / "unit.log"
        code = run_command(["bash", "-c", unit["command"]], REPO, env, log, timeout)
        if code is None:
            return [Outcome(name, "(unit bench)", "fail", f"timed out after {timeout} s")]
        passed = failed = None
        for line in log.read_text(errors="replace").splitlines():
            if match := SUMMARY_RE.search(line):
                passed = int(match.group(1))
                extra = FAILED_RE.search(line)
                failed = int(extra.group(1)) if extra else 0
        if passed is None:
            return [Outcome(name, "(unit bench)", "fail", f"no count line, exit code {code}")]
        outcomes = [Outcome(name, f"case {index + 1}", "pass") for index in range(passed)]
        outcomes += [Outcome(name, f"failed case {index + 1}", "fail", f"see {rel(log)}")
                     for index in range(failed)]
        if not outcomes or (code != 0 and failed == 0):
            outcomes.append(Outcome(name, "(unit bench)", "fail", f"exit code {code}"))
        if self.args.coverage and not any(data.glob("*.dat")):
            outcomes.append(Outcome(name, "(coverage)", "fail", f"no coverage data in {rel(data)}"))
        return outcomes

    # order of the runs

    def times_prefix(self):
        """Four-state runs keep their bare names in times.json, the others a prefix of their own."""
        if self.simulator == "poppy":
            return ""
        return f"{self.simulator}{'-coverage' if self.args.coverage else ''}:"

    def load_times(self):
        try:
            times = json.loads((self.build / TIMES_FILE).read_text())
        except (OSError, ValueError):
            return {}
        prefix = self.times_prefix()
        return {name[len(prefix):]: float(seconds) for name, seconds in times.items()
                if isinstance(seconds, (int, float)) and name.startswith(prefix)
                and (prefix or ":" not in name)}

    def save_times(self, walls):
        if self.args.testcase or not walls:
            return
        path = self.build / TIMES_FILE
        try:
            times = json.loads(path.read_text())
        except (OSError, ValueError):
            times = {}
        if not isinstance(times, dict):
            times = {}
        prefix = self.times_prefix()
        times.update({prefix + name: round(seconds, 1) for name, seconds in walls.items()})
        # make test runs several runners side by side, so a reader never sees half a file
        scratch = path.with_name(f"{path.name}.{os.getpid()}")
        try:
            path.parent.mkdir(parents=True, exist_ok=True)
            scratch.write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")
            os.replace(scratch, path)
        except OSError as error:
            print(f"run_tests: {rel(path)} not written: {error}")

    def order(self, tasks):
        """Longest first, so that the parallel jobs end together: the wall time of the last run
        in this build folder, else the expected time, else a quarter of the time-out."""
        measured = self.load_times()
        expected = EXPECTED_SECONDS if self.simulator == "poppy" else EXPECTED_SECONDS_VERILATOR

        def weight(item):
            name = task_name(item)
            if name in measured:
                return measured[name]
            if name in expected:
                return expected[name]
            kind, what = item
            if kind == "suite":
                return what.timeout / 4
            if kind == "unit":
                return int(what.get("timeout", UNIT_TIMEOUT)) / 4
            return MODEL_TIMEOUT / 4

        return sorted(tasks, key=weight, reverse=True)

    def spread_builds(self, tasks):
        """The first suite of each shared build first, then the second of each, and so on, so that
        a suite rarely waits for a build that another job has just started."""
        seen = {}

        def rank(item):
            kind, what = item
            if kind != "suite":
                return 0
            key = self.build_key(what)
            seen[key] = seen.get(key, -1) + 1
            return seen[key]

        ranks = [rank(item) for item in tasks]
        return [item for _, _, item in sorted(zip(ranks, range(len(tasks)), tasks), key=lambda t: t[:2])]

    def cpu_lines(self):
        """Build and run times of each shared build and its suites, and the total CPU time."""
        if not self.builds:
            return []
        lines = ["CPU time of each build and its runs (wall s, CPU s):"]
        total = 0.0
        for entry in sorted(self.builds.values(), key=lambda e: e.get("name", "")):
            if "cpu" not in entry:
                continue
            total += entry["cpu"]
            lines.append(f"  {entry['name']}: build {entry['wall']:.0f} s, {entry['cpu']:.0f} s CPU")
            for name in entry["suites"]:
                if name in self.run_cpu:
                    _, wall, cpu = self.run_cpu[name]
                    total += cpu
                    lines.append(f"    {name}: run {wall:.0f} s, {cpu:.0f} s CPU")
        lines.append(f"  total CPU {total:.0f} s")
        return lines

    # all of it

    def run(self, suites, with_model, units=()):
        tasks = [("model", None)] if with_model else []
        tasks += [("unit", unit) for unit in units]
        tasks += [("suite", suite) for suite in suites]
        tasks = self.order(tasks)
        if self.simulator == "verilator":
            tasks = self.spread_builds(tasks)
        workers = max(1, min(self.jobs, len(tasks)))
        self.threads = max(1, self.jobs // workers)
        self.times = {}
        self.walls = {}
        self.run_cpu = {}
        self.builds = {}
        self.build_lock = threading.Lock()
        self.runtime_locks = {}
        started = time.monotonic()

        def task(item):
            kind, what = item
            begin = time.monotonic()
            if kind == "model":
                result = self.run_model_tests()
            elif kind == "unit":
                result = self.run_unit(what)
            else:
                result = self.run_suite(what)
            self.walls[task_name(item)] = time.monotonic() - begin
            report(result, time.monotonic() - begin, what if kind == "suite" else None, self.times)
            return result

        outcomes = []
        with ThreadPoolExecutor(max_workers=workers) as pool:
            for result in pool.map(task, tasks):
                outcomes += result
        if self.args.coverage and (suites or units):
            outcomes += self.merge_coverage(suites, units)
        self.save_times(self.walls)
        return outcomes, time.monotonic() - started


def prune_objects(objects):
    """Delete what the linked model no longer needs, the precompiled headers above all, which
    take some 200 MB a model. The runs, their coverage files and the merge read none of it, and
    the next build of the model verilates and compiles afresh, mostly from the compiler cache."""
    for path in objects.iterdir():
        if path.suffix in BUILD_ONLY_SUFFIXES and path.is_file():
            try:
                path.unlink()
            except OSError as error:
                print(f"run_tests: {rel(path)} not deleted: {error}")


def task_name(item):
    kind, what = item
    if kind == "model":
        return "model"
    return what["name"] if kind == "unit" else what.name


def rel(path):
    try:
        return str(Path(path).resolve().relative_to(REPO))
    except ValueError:
        return str(path)


def report(outcomes, seconds, suite, times):
    if not outcomes:
        return
    head = f"{outcomes[0].group}: {len(outcomes)} results in {seconds:.0f} s"
    if suite is not None and suite.name in times:
        build, wait, run = times[suite.name]
        if build is not None:
            head += f" (model {build} ready after {wait:.0f} s, run {run:.0f} s)"
        else:
            head += f" (run {run:.0f} s)"
    if suite is not None and suite.known_issue:
        head += f" (known issue: {suite.known_issue})"
    lines = [head]
    for outcome in outcomes:
        label = {"pass": "PASS", "fail": "FAIL", "skip": "SKIP"}[outcome.status]
        if outcome.known_issue and outcome.status == "fail":
            label = "FAIL (known issue)"
        text = f"{label:18} {outcome.group}: {outcome.test}"
        if outcome.detail:
            text += ": " + (outcome.detail if len(outcome.detail) <= 160 else outcome.detail[:157] + "...")
        lines.append(text)
    print("\n".join(lines), flush=True)


def summarise(outcomes):
    passed = sum(o.status == "pass" for o in outcomes)
    skipped = sum(o.status == "skip" for o in outcomes)
    failed = sum(o.status == "fail" and not o.known_issue for o in outcomes)
    known = sum(o.status == "fail" and bool(o.known_issue) for o in outcomes)
    for group in sorted({o.group for o in outcomes if o.known_issue}):
        if not any(o.group == group and o.status == "fail" for o in outcomes):
            print(f"note: suite {group} is flagged as a known issue but passes")
    final = f"{passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else "")
    return [f"known issues: {known} failed", final], passed + failed + known + skipped, failed


def wall_times(walls):
    if not walls:
        return []
    width = max(len(name) for name in walls)
    lines = ["wall time of each run:"]
    for name, seconds in sorted(walls.items(), key=lambda item: -item[1]):
        lines.append(f"  {name:{width}}  {seconds:5.0f} s")
    return lines


def finish(lines, summary):
    print("\n".join(lines))
    if summary:
        summary.parent.mkdir(parents=True, exist_ok=True)
        summary.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", action="append", help="run only this suite (repeatable)")
    parser.add_argument("--exclude", action="append", default=[], help="leave out this suite (repeatable)")
    parser.add_argument("--testcase", help="run only these tests of the suite, separated by commas")
    parser.add_argument("--fail-fast", action="store_true",
                        help="end a suite at its first failed test or simulator error")
    parser.add_argument("--sim", choices=SIMULATORS, help="simulator (default: poppy)")
    parser.add_argument("--seed", type=int, help="seed for every suite in place of its own")
    parser.add_argument("--jobs", type=int, help="parallel runs (default: nproc)")
    parser.add_argument("--build-dir", type=Path, default=Path("build"),
                        help="folder for builds and logs, relative to the repository (default: build)")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only: line and branch coverage into <build-dir>/coverage")
    parser.add_argument("--model", action="store_true", help="also run pytest on dv/model")
    parser.add_argument("--units", action="store_true", help="also run the unit benches of dv/unit")
    parser.add_argument("--summary", type=Path, help="write the closing lines here too")
    args = parser.parse_args()

    if args.testcase and len(args.suite or []) != 1:
        parser.error("--testcase needs exactly one --suite")
    if args.coverage and args.sim != "verilator":
        parser.error("--coverage needs --sim verilator")
    tool = args.sim or "poppy"
    if shutil.which(tool) is None:
        print(f"run_tests: {tool} is not on PATH")
        finish(["known issues: 0 failed", "0 passed, 1 failed"], args.summary)
        return 1
    try:
        suites = load_suites()
        check_known_issue_tests(suites)
        unknown = sorted((set(args.suite or []) | set(args.exclude)) - {s.name for s in suites})
        if unknown:
            raise ConfigError(f"no suite named {', '.join(unknown)} in {rel(SUITE_LIST)}")
        if args.suite:
            suites = [s for s in suites if s.name in args.suite]
        suites = [s for s in suites if s.name not in args.exclude]
    except ConfigError as error:
        print(f"run_tests: {error}")
        finish(["known issues: 0 failed", "0 passed, 1 failed"], args.summary)
        return 1

    units = []
    if args.units:
        units = (yaml.safe_load(UNIT_LIST.read_text()) or {}).get("units") or []
    runner = Runner(args)
    outcomes, seconds = runner.run(suites, args.model, units)
    lines, ran, failed = summarise(outcomes)
    lines = wall_times(runner.walls) + runner.cpu_lines() + lines
    print(f"run time {seconds:.0f} s")
    if ran == 0:
        print("run_tests: no test ran, which fails the run")
    finish(lines, args.summary)
    return 1 if failed or ran == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
