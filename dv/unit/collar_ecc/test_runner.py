import os
import re
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
UNIT = HERE.parent
if str(UNIT) not in sys.path:
    sys.path.insert(0, str(UNIT))
from model_cache import clear, model_current, prune  # noqa: E402
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("GMB_BUILD_DIR", ROOT / "build" / "unit" / "collar_ecc"))
RTL = Path(os.environ.get("RTL_ROOT", ROOT / "rtl")).resolve()
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))
JOBS = int(os.environ.get("GMB_JOBS", 2))
BUILD_ARGS = ["--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
# set by the test runner for coverage: line and branch points, data written into this folder
COVERAGE_DIR = os.environ.get("GMB_COVERAGE_DIR", "")
if COVERAGE_DIR:
    BUILD_ARGS.append("--coverage-line")


def coverage_plusargs(name):
    return [f"+verilator+coverage+file+{Path(COVERAGE_DIR) / f'{name}.dat'}"] if COVERAGE_DIR else []


DESIGN = ["gmb_pkg.sv", "gmb_chk_pkg.sv", "gmb_ecc_enc.sv", "gmb_ecc_dec.sv", "gmb_collar.sv"]

# data bits, read latency, ports, seed
CONFIGS = {
    "d8_rl1_1p": (8, 1, 1, 31),
    "d8_rl2_2p": (8, 2, 2, 32),
    "d16_rl1_2p": (16, 1, 2, 33),
    "d32_rl2_1p": (32, 2, 1, 34),
    "d135_rl2_2p": (135, 2, 2, 35),
}


def checker_sources():
    """The wrapper's bind file and every checker it binds, the collar's among them."""
    bind = RTL / "gmb_mem_wrap_bind.sv"
    checkers = re.findall(r"^bind\s+\w+\s+(\w+)", bind.read_text(), re.MULTILINE)
    return [RTL / f"{checker}.sv" for checker in dict.fromkeys(checkers)] + [bind]


def build_config(name):
    data_bits, read_latency, ports, _ = CONFIGS[name]
    folder = BUILD / name
    parameters = {"DATA_BITS": data_bits, "READ_LATENCY": read_latency, "PORTS": ports}
    sources = [RTL / source for source in DESIGN] + checker_sources() + [HERE / "tb_collar_ecc.sv"]
    settings = ([str(source) for source in sources], BUILD_ARGS, parameters)
    sim = get_runner("verilator")
    if model_current(folder, "tb_collar_ecc", settings):
        return sim, folder
    clear(folder)
    sim.build(
        sources=sources,
        hdl_toplevel="tb_collar_ecc",
        build_dir=folder,
        build_args=BUILD_ARGS,
        parameters=parameters,
        timescale=("1ps", "1ps"),
        always=True,
        log_file=folder / "build.log",
    )
    prune(folder, settings)
    return sim, folder


def run_config(name):
    data_bits, read_latency, ports, seed = CONFIGS[name]
    sim, folder = build_config(name)
    results = folder / "results.xml"
    try:
        sim.test(
            hdl_toplevel="tb_collar_ecc",
            hdl_toplevel_lang="verilog",
            test_module="test_collar_ecc",
            test_dir=folder,
            build_dir=folder,
            seed=seed,
            results_xml=results,
            log_file=folder / "sim.log",
            plusargs=coverage_plusargs(name),
            extra_env={"COLLAR_DATA_BITS": str(data_bits),
                       "COLLAR_READ_LATENCY": str(read_latency),
                       "COLLAR_PORTS": str(ports)},
        )
    except SystemExit:
        # under pytest the runner exits on a failed test; the results file still counts them
        pass
    return get_results(results)


@pytest.fixture(scope="module")
def outcomes():
    BUILD.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, JOBS)) as pool:
        futures = {name: pool.submit(run_config, name) for name in CONFIGS}
    done = {}
    for name, future in futures.items():
        try:
            done[name] = future.result()
        except (Exception, SystemExit) as error:  # a broken build fails its configuration only
            done[name] = error
    return done


@pytest.mark.parametrize("name", sorted(CONFIGS))
def test_collar_ecc(outcomes, name):
    outcome = outcomes[name]
    if isinstance(outcome, (Exception, SystemExit)):
        pytest.fail(f"{name}: {outcome}, see {BUILD / name}")
    total, failed = outcome
    assert total > 0, f"{name}: no test ran, see {BUILD / name / 'sim.log'}"
    assert failed == 0, f"{name}: {failed} of {total} tests failed, see {BUILD / name / 'sim.log'}"


# GMB_BUILD_ONLY=1 python3 test_runner.py builds every configuration and runs none, so that a
# mutant that does not build is told apart from one that a test catches
if __name__ == "__main__":
    if not os.environ.get("GMB_BUILD_ONLY"):
        sys.exit("test_runner: run it under pytest, or with GMB_BUILD_ONLY=1 to build only")
    BUILD.mkdir(parents=True, exist_ok=True)
    for config in CONFIGS:
        build_config(config)
