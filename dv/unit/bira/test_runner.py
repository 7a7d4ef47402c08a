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
BUILD = Path(os.environ.get("GMB_BUILD_DIR", ROOT / "build" / "unit" / "bira"))
RTL = Path(os.environ.get("RTL_ROOT", ROOT / "rtl")).resolve()
# the simulator's Python imports the test module and the reference model from these
for folder in (HERE, ROOT / "dv"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
JOBS = int(os.environ.get("GMB_JOBS", os.cpu_count() or 2))
BUILD_ARGS = ["--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
# set by the test runner for coverage: line and branch points, data written into this folder
COVERAGE_DIR = os.environ.get("GMB_COVERAGE_DIR", "")
if COVERAGE_DIR:
    BUILD_ARGS.append("--coverage-line")


def coverage_plusargs(name):
    return [f"+verilator+coverage+file+{Path(COVERAGE_DIR) / f'{name}.dat'}"] if COVERAGE_DIR else []


DESIGN = ["gmb_pkg.sv", "gmb_bira_encode.sv", "gmb_bira_queue.sv", "gmb_bira_loop.sv",
          "gmb_bira_search.sv", "gmb_bira.sv"]

# spare rows, spare columns, width, depth, log2 of the column mux, seed
CONFIGS = {
    "r0_c1_w144": (0, 1, 144, 1024, 2, 11),
    "r1_c0_w32": (1, 0, 32, 256, 1, 12),
    "r1_c1_w8": (1, 1, 8, 64, 0, 13),
    "r0_c2_w17": (0, 2, 17, 320, 3, 14),
    "r2_c0_w144": (2, 0, 144, 2560, 2, 15),
    "r1_c2_w72": (1, 2, 72, 1536, 3, 16),
    "r2_c1_w3": (2, 1, 3, 128, 0, 17),
    "r2_c2_w144": (2, 2, 144, 512, 0, 18),
    "r2_c2_w40": (2, 2, 40, 64, 1, 19),
    "r2_c2_w1": (2, 2, 1, 2048, 3, 20),
}


def checker_sources():
    """The wrapper's bind file and every checker it binds, the analyzer's among them."""
    bind = RTL / "gmb_mem_wrap_bind.sv"
    checkers = re.findall(r"^bind\s+\w+\s+(\w+)", bind.read_text(), re.MULTILINE)
    return [RTL / f"{checker}.sv" for checker in dict.fromkeys(checkers)] + [bind]


def build_config(name):
    spare_rows, spare_cols, width, depth, col_mux_log2, _ = CONFIGS[name]
    parameters = {"SPARE_ROWS": spare_rows, "SPARE_COLS": spare_cols, "WIDTH": width,
                  "DEPTH": depth, "COL_MUX_LOG2": col_mux_log2}
    folder = BUILD / name
    sources = [RTL / source for source in DESIGN] + checker_sources() + [HERE / "tb_bira.sv"]
    settings = ([str(source) for source in sources], BUILD_ARGS, parameters)
    sim = get_runner("verilator")
    if model_current(folder, "tb_bira", settings):
        return sim, folder
    clear(folder)
    sim.build(
        sources=sources,
        hdl_toplevel="tb_bira",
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
    seed = CONFIGS[name][-1]
    sim, folder = build_config(name)
    results = folder / "results.xml"
    try:
        sim.test(
            hdl_toplevel="tb_bira",
            hdl_toplevel_lang="verilog",
            test_module="test_bira_unit",
            test_dir=folder,
            build_dir=folder,
            seed=seed,
            results_xml=results,
            log_file=folder / "sim.log",
            plusargs=coverage_plusargs(name),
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
def test_bira(outcomes, name):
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
