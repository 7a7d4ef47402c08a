import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env.faults import random_faults  # noqa: E402
from env.predict import model_faults  # noqa: E402
from env.safety import REG, SafetyBench  # noqa: E402
from model import MacroSetup, RunSettings  # noqa: E402
from model.powerup import run_powerup  # noqa: E402
from test_ctrl_table import (  # noqa: E402
    CTRL_MAX,
    ERR_BAD_VALUE,
    TABLES,
    ApbPort,
    TapPort,
    absent_ctrls,
    check_absent_ctrl_registers,
    check_busy_bits,
    check_log_sel,
    check_log_tdr,
    check_prog_sel,
    check_status_bits,
    failing_run,
    march_with_faults,
    read,
    refused,
    write,
)
from test_powerup import check_results  # noqa: E402

# clk cycles of the longest power-up run of the tables, with room for the stops
POWERUP_LIMIT = 400_000


def powerup_faults(bench):
    """A few faults on the power-up macros of every controller, placed in their first rows so
    that the logs stay short."""
    rng = bench.rng
    faults = {}
    for ctrl in range(bench.num_ctrls):
        macros = [m for m in bench.table.ctrl_macros(ctrl) if bench.table[m].get("powerup", 1)]
        for macro in rng.sample(macros, min(2, len(macros))):
            faults[macro] = random_faults(rng, bench.mtable[macro], rng.randint(1, 2), bench.addresses(macro, 0, 1))
    return faults


async def powerup_with_faults(bench):
    """Power-on with every func_rst_n, faults and seeded contents in place before their
    release, and the power-up run compared with the model; returns the prediction. The model
    needs the contents, because a transition fault can keep a cell from the first write."""
    await bench.start(release=0, wait_powerup=False)
    faults = powerup_faults(bench)
    await bench.set_faults(faults)
    macros = frozenset(m for m in range(len(bench.table)) if bench.table[m].get("powerup", 1))
    for macro in sorted(macros):
        await bench.faults.fill_seeded(macro, bench.fill_seed(macro))
    initial = bench.start_contents(RunSettings(select=macros))
    setups = {m: MacroSetup(faults=model_faults(faults.get(m, ())), initial=initial[m]) for m in macros}
    prediction = run_powerup(bench.mtable, set(range(bench.num_ctrls)), bench.table.data["budget"],
                             bench.link_stages, setups)
    bench.log.info("power-up run of %d macros, %d run cycles and %d log entries predicted",
                   len(prediction.run.lanes), prediction.run_cycles,
                   sum(len(entries) for entries in prediction.run.logs.values()))
    bench.dut.func_rst_n.value = bench.all_ctrls
    await bench.wait_powerup(prediction.ctrls, POWERUP_LIMIT, step=1024, restart=True)
    await check_results(bench, prediction, "power-up run")
    bench.scoreboard.check_equal("safety_error", int(bench.dut.safety_error.value), prediction.safety_error_bits())
    return prediction


async def check_safety_bits(bench, port, prediction):
    """SAFETY_STATUS has no bit of an absent controller, and safety_error is as wide as the
    table's controllers."""
    status = await read(bench, port, REG["SAFETY_STATUS"])
    bench.scoreboard.check_equal(f"{port.name} SAFETY_STATUS.SAFETY_ERROR", status & 0xFF,
                                 prediction.safety_error_bits())
    bench.scoreboard.check_equal(f"{port.name} SAFETY_STATUS.POWERUP_DONE", (status >> 8) & 0xFF,
                                 prediction.done_bits())
    bench.scoreboard.check_equal(f"{port.name} SAFETY_STATUS.POWERUP_PASS", (status >> 16) & 0xFF,
                                 prediction.pass_bits())
    bench.scoreboard.check_equal("safety_error width", len(bench.dut.safety_error), bench.num_ctrls)
    absent = 0xFF & ~bench.all_ctrls
    await write(bench, port, REG["SAFETY_CLEAR"], absent)
    bench.scoreboard.check_equal(f"{port.name} SAFETY_STATUS after SAFETY_CLEAR of absent controllers",
                                 await read(bench, port, REG["SAFETY_STATUS"]), status)
    bench.scoreboard.check_equal("safety_error after SAFETY_CLEAR of absent controllers",
                                 int(bench.dut.safety_error.value), prediction.safety_error_bits())


async def check_online_ctrl(bench, port):
    """ONLINE_CTRL keeps the enables of built controllers only, with no macro taking part."""
    for index in range(4):
        await write(bench, port, REG["ONLINE_MACRO0"] + 4 * index, 0)
    await write(bench, port, REG["ONLINE_CTRL"], 0xFF)
    bench.scoreboard.check_equal(f"{port.name} ONLINE_CTRL after writing 0xff",
                                 await read(bench, port, REG["ONLINE_CTRL"]), bench.all_ctrls)
    await write(bench, port, REG["ONLINE_CTRL"], 0)


async def check_fault_sel(bench, port, prediction):
    """A FAULT_SEL write that names an absent controller is refused with BAD_VALUE and keeps
    the selection, whose fault record FAULT_INFO and FAULT_WHERE still show."""
    records = prediction.fault_records()
    for ctrl in range(bench.num_ctrls):
        await write(bench, port, REG["FAULT_SEL"], ctrl)
        expected = (records[ctrl].info_word(), records[ctrl].where) if ctrl in records else (0, 0)
        seen = (await read(bench, port, REG["FAULT_INFO"]), await read(bench, port, REG["FAULT_WHERE"]))
        bench.scoreboard.check_equal(f"{port.name} fault record of controller {ctrl}", seen, expected)
    ctrl = max(records, default=bench.num_ctrls - 1)
    expected = (records[ctrl].info_word(), records[ctrl].where) if ctrl in records else (0, 0)
    await write(bench, port, REG["FAULT_SEL"], ctrl)
    for absent in absent_ctrls(bench):
        await refused(bench, port, ERR_BAD_VALUE, REG["FAULT_SEL"], True, absent,
                      f"{port.name} FAULT_SEL naming controller {absent}")
        bench.scoreboard.check_equal(f"{port.name} FAULT_SEL after naming controller {absent}",
                                     await read(bench, port, REG["FAULT_SEL"]), ctrl)
        seen = (await read(bench, port, REG["FAULT_INFO"]), await read(bench, port, REG["FAULT_WHERE"]))
        bench.scoreboard.check_equal(f"{port.name} fault record after FAULT_SEL naming controller {absent}",
                                     seen, expected)


async def online_windows(bench, ctrl, count=2, limit=40_000):
    """Lets the engine of controller ctrl complete a few windows on its first macro and stops
    it; returns the macro and ONLINE_COUNT.WINDOWS."""
    macro = bench.table.ctrl_macros(ctrl)[0]
    await bench.online_setup(enable=0, words=4, interval=32, timeout=256, macros=(macro,))
    await bench.write(REG["ONLINE_SEL"], ctrl)
    await bench.write(REG["ONLINE_CTRL"], 1 << ctrl)
    waited = 0
    while (await bench.read(REG["ONLINE_COUNT"])) & 0xFFFF < count:
        if waited > limit:
            bench.scoreboard.error(f"fewer than {count} windows of controller {ctrl} after {waited} clk")
            break
        await bench.clk_cycles(256)
        waited += 256
    await bench.write(REG["ONLINE_CTRL"], 0)
    while (await bench.read(REG["ONLINE_STATUS"])) & 3:
        await bench.clk_cycles(64)
    return macro, await bench.read(REG["ONLINE_COUNT"])


async def check_online_sel(bench, port, ctrl, macro, count):
    """An ONLINE_SEL write that names an absent controller is refused with BAD_VALUE and keeps
    the selection, whose ONLINE_COUNT and ONLINE_STATUS still show."""
    await write(bench, port, REG["ONLINE_SEL"], ctrl)
    for absent in absent_ctrls(bench):
        await refused(bench, port, ERR_BAD_VALUE, REG["ONLINE_SEL"], True, absent,
                      f"{port.name} ONLINE_SEL naming controller {absent}")
        bench.scoreboard.check_equal(f"{port.name} ONLINE_SEL after naming controller {absent}",
                                     await read(bench, port, REG["ONLINE_SEL"]), ctrl)
        bench.scoreboard.check_equal(f"{port.name} ONLINE_COUNT after ONLINE_SEL naming controller {absent}",
                                     await read(bench, port, REG["ONLINE_COUNT"]), count)
        status = await read(bench, port, REG["ONLINE_STATUS"])
        bench.scoreboard.check_equal(f"{port.name} ONLINE_STATUS.MACRO after ONLINE_SEL naming controller {absent}",
                                     (status >> 4) & 0x7F, macro)


async def select_registers(bench, port, prediction, online):
    assert bench.num_ctrls < CTRL_MAX, f"table {bench.table.name} has {bench.num_ctrls} controllers"
    bench.scoreboard.max_report = 400
    await check_absent_ctrl_registers(bench, port)
    await check_safety_bits(bench, port, prediction)
    await check_fault_sel(bench, port, prediction)
    await check_online_sel(bench, port, *online)
    await check_online_ctrl(bench, port)
    await check_prog_sel(bench, port)
    await check_busy_bits(bench, port)
    ctrl = bench.num_ctrls - 1
    result = await failing_run(bench, ctrl)
    await check_status_bits(bench, port, result)
    if port.name == "TAP":
        await check_log_tdr(bench, result, ctrl)
    await check_log_sel(bench, port, result, ctrl)


@cocotb.test()
async def powerup_and_absent_controllers(dut):
    """The power-up run with faults against the model, then every controller select naming an
    absent controller, over APB and through the TAP."""
    bench = SafetyBench(dut, TABLES, watchdog_cycles=2_000_000)
    prediction = await powerup_with_faults(bench)
    ctrl = bench.num_ctrls - 1
    online = (ctrl, *await online_windows(bench, ctrl))
    for port in (ApbPort(bench), TapPort(bench)):
        await select_registers(bench, port, prediction, online)
    bench.finish()


async def march_apb(bench, settings, faults):
    """One run set up, started and read out over APB, compared with the model."""
    result = bench.predict(settings, faults)
    await bench.prepare_apb(settings, faults)
    await bench.write(REG["RUN_CTRL"], 1)
    # ctrl_done of the last run is still high when the write returns
    await bench.clk_cycles(16)
    await bench.wait_done(max_cycles=400_000)
    ctrls = sorted({bench.table[m]["ctrl"] for m in settings.select})
    seen = await bench.read_results(ctrls, method="apb")
    bench.scoreboard.compare_result(result, seen)
    bench.check_status(seen, result)


@cocotb.test()
async def march_cm_with_faults(dut):
    """March C- over every macro with random faults, through the TAP and over APB, with every
    controller held in functional reset so that no power-up run is due."""
    bench = SafetyBench(dut, TABLES, watchdog_cycles=2_000_000)
    await bench.start(release=0, wait_powerup=False)
    await march_with_faults(bench, "tdr")
    select = frozenset(range(len(bench.table)))
    settings = RunSettings(algo=0, bg=2, row_last=1, select=select)
    faults = {}
    for macro in sorted(select):
        if bench.rng.random() < 0.7:
            faults[macro] = random_faults(bench.rng, bench.mtable[macro], bench.rng.randint(1, 3),
                                          bench.addresses(macro, 0, 1))
    await march_apb(bench, settings, faults)
    bench.finish()
