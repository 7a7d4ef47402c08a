#!/usr/bin/env python3
"""Run the SymbiYosys proofs of dv/formal, or the deliberate test bugs against them."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL_DIR = ROOT / "dv" / "formal"
RTL_DIR = ROOT / "rtl"

# wall seconds of each task in a make formal held to two cores, for the order of a fresh build
# folder; later runs go by formal/times.json in the build folder
EXPECTED_SECONDS = {
    "gmb_bira_queue_prove_r1c2": 300, "gmb_tck_bridge_prove": 104, "gmb_ecc_prove_d64": 51,
    "gmb_cread_order_bmc_6x2": 45, "gmb_scheduler_flags_cover_3x2_link3": 30,
    "gmb_cread_order_bmc_3x4": 24, "gmb_tck_bridge_cover": 23,
    "gmb_cread_order_bmc_4x1": 22, "gmb_collar_prove_safety_ecc": 20,
    "gmb_collar_prove_prod_2p_ecc": 19, "gmb_log_fifo_prove_depth4": 9,
    "gmb_log_fifo_prove_depth5": 8, "gmb_fail_fifo_prove_full_log_link3": 8, "gmb_ecc_prove_d32": 8,
    "gmb_addr_order_cover_12x4": 7, "gmb_bira_queue_prove_r2c2": 7, "gmb_fail_fifo_prove_link3": 7,
    "gmb_fail_fifo_prove_ecc_link1": 6, "gmb_scheduler_flags_cover_3x2_link1": 6,
    "gmb_bira_queue_cover_r2c2": 6, "gmb_scheduler_flags_prove_16x3_link3": 6,
    "gmb_cread_order_bmc_6x2_single": 5, "gmb_cread_next_prove_6x2": 4,
    "gmb_fail_fifo_prove_link1": 4, "gmb_bira_queue_prove_r2c1": 4, "gmb_cread_next_prove_3x4": 4,
    "gmb_collar_prove_safety": 3, "gmb_collar_prove_safety_2p": 3, "gmb_access_rsp_cover_safety": 3,
    "gmb_fail_fifo_prove_link0": 3, "gmb_scheduler_flags_prove_3x2_link3": 3,
    "gmb_collar_prove_prod_2p": 3, "gmb_fail_fifo_prove_full_log_link0": 3,
    "gmb_bira_queue_prove_r2c0": 2, "gmb_collar_prove_prod": 2, "gmb_bira_queue_prove_r0c0": 2,
    "gmb_scheduler_flags_prove_3x2_link0": 2, "gmb_access_rsp_prove_safety": 2,
    "gmb_fail_fifo_cover_link3": 2, "gmb_addr_order_cover_6x2": 2,
    "gmb_scheduler_flags_prove_3x2_link1": 2, "gmb_collar_cover_safety_ecc": 2,
    "gmb_bira_queue_prove_r0c2": 2, "gmb_cread_order_cover_3x4": 2, "gmb_regs_rsp_cover_safety": 2,
    "gmb_regs_rsp_prove_prod": 2, "gmb_bira_queue_prove_r1c1": 2, "gmb_cread_next_prove_4x1": 2,
    "gmb_cread_order_cover_6x2": 2, "gmb_ecc_prove_d8": 2, "gmb_fail_fifo_cover_link1": 2,
    "gmb_addr_order_prove_6x2": 1, "gmb_collar_cover_safety_2p": 1,
    "gmb_regs_rsp_prove_safety_small": 1, "gmb_bira_queue_prove_r0c1": 1,
    "gmb_collar_cover_safety": 1, "gmb_cread_order_cover_4x1": 1, "gmb_addr_order_prove_12x4": 1,
    "gmb_bira_queue_prove_r1c0": 1, "gmb_regs_rsp_prove_safety": 1, "gmb_cread_next_cover_3x4": 1,
    "gmb_collar_cover_prod": 1, "gmb_cread_next_cover_6x2": 1, "gmb_cread_next_cover_4x1": 1,
    "gmb_cread_order_cover_6x2_single": 1, "gmb_ecc_cover_d8": 1, "gmb_log_fifo_cover_depth4": 1,
    "gmb_repair_hold_prove_r1c1": 1, "gmb_repair_hold_prove_r2c0": 1, "gmb_repair_hold_cover_r1c1": 1,
}


def read_tasks(sby_path):
    tasks = []
    section = None
    for line in sby_path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            section = stripped
            continue
        if section == "[tasks]" and stripped:
            tasks.append(stripped.split()[0])
    return tasks


def write_job(sby_path, workdir, rtl_dir):
    # the [files] paths become absolute, so that the job runs from its own folder
    lines = []
    section = None
    for line in sby_path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            section = stripped
        elif section == "[files]" and stripped:
            source = (sby_path.parent / stripped).resolve()
            if RTL_DIR in source.parents:
                source = rtl_dir / source.relative_to(RTL_DIR)
            if not source.is_file():
                raise FileNotFoundError(f"{sby_path.name}: {source} not found")
            line = str(source)
        lines.append(line)
    workdir.mkdir(parents=True, exist_ok=True)
    job = workdir / "job.sby"
    job.write_text("\n".join(lines) + "\n")
    return job


def run_task(sby_path, task, workdir, rtl_dir, timeout):
    if workdir.exists():
        shutil.rmtree(workdir)
    job = write_job(sby_path, workdir, rtl_dir)
    log_path = workdir / "sby.log"
    start = time.monotonic()
    # abc has been seen to hang with TERM unset or dumb and a long TMPDIR, so both are set here
    env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM") or "xterm")
    if env["TERM"] == "dumb":
        env["TERM"] = "xterm"
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sby", "-f", job.name, task], cwd=workdir, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True, env=env)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", time.monotonic() - start, log_path, ""
    seconds = time.monotonic() - start
    text = log_path.read_text()
    done = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    status = done[-1] if done else "ERROR"
    if process.returncode != 0 and status == "PASS":
        status = "ERROR"
    detail = ""
    if status != "PASS":
        pass
    elif "successful proof by k-induction" in text:
        detail = "k-induction"
    elif re.search(r"engine_0 \(abc pdr\) returned PASS", text):
        detail = "pdr"
    elif "mode bmc" in job.read_text() and f"{task}" in text and "bmc" in task:
        depth = re.search(r"bmc: depth (\d+)", job.read_text())
        detail = f"bounded, depth {depth.group(1) if depth else '?'}"
    elif re.search(r"engine_0 \(smtbmc \w+\) returned pass", text):
        detail = "all covers reached"
    return status, seconds, log_path, detail


def proof_jobs(selected):
    jobs = []
    for sby_path in sorted(FORMAL_DIR.glob("*.sby")):
        for task in read_tasks(sby_path):
            name = f"{sby_path.stem}_{task}"
            if selected and not any(re.fullmatch(pattern, name) for pattern in selected):
                continue
            jobs.append((name, sby_path, task))
    return jobs


def load_times(build_dir):
    try:
        times = json.loads((build_dir / "times.json").read_text())
    except (OSError, ValueError):
        return {}
    return {name: float(seconds) for name, seconds in times.items() if isinstance(seconds, (int, float))}


def save_times(build_dir, results):
    times = dict(load_times(build_dir))
    times.update({name: round(result[1], 1) for name, result in results.items() if result[1] > 0})
    try:
        (build_dir / "times.json").write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")
    except OSError as error:
        print(f"formal: {build_dir / 'times.json'} not written: {error}")


def longest_first(jobs, build_dir):
    """The tasks of the last run in this build folder, else the expected ones, start in order of
    their run time, and a task known to neither starts first, so that no long task is left to
    run alone at the end."""
    times = dict(EXPECTED_SECONDS, **load_times(build_dir))
    return sorted(jobs, key=lambda job: -times.get(job[0], float("inf")))


def run_proofs(args, build_dir):
    jobs = proof_jobs(args.only)
    if not jobs:
        print("no formal task selected")
        return 1
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(run_task, sby_path, task, build_dir / name, RTL_DIR, args.timeout): name
            for name, sby_path, task in longest_first(jobs, build_dir)
        }
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            try:
                results[name] = future.result()
            except Exception as error:  # a job that cannot be set up fails
                results[name] = ("ERROR", 0.0, None, str(error))
            status, seconds, log_path, detail = results[name]
            print(f"{status:8s} {name:36s} {seconds:7.1f} s  {detail}", flush=True)
    save_times(build_dir, results)
    failed = [name for name, result in results.items() if result[0] != "PASS"]
    summary = [f"{results[name][0]:8s} {name:36s} {results[name][1]:7.1f} s  {results[name][3]}"
               for name, _, _ in jobs]
    summary.append(f"formal: {len(jobs) - len(failed)} passed, {len(failed)} not passed")
    (build_dir / "summary.txt").write_text("\n".join(summary) + "\n")
    print(summary[-1])
    for name in failed:
        print(f"see {results[name][2]}")
    return 1 if failed else 0


def read_bugs(path):
    bugs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 5:
            raise ValueError(f"{path}:{number}: expected 5 tab-separated fields")
        bugs.append(fields)
    return bugs


def run_bug(bug, build_dir, timeout):
    bug_id, rtl_file, old, new, job_name = bug
    bug_dir = build_dir / "bugs" / bug_id
    if bug_dir.exists():
        shutil.rmtree(bug_dir)
    rtl_copy = bug_dir / "rtl"
    shutil.copytree(RTL_DIR, rtl_copy)
    target = rtl_copy / Path(rtl_file).name
    text = target.read_text()
    if text.count(old) != 1:
        return bug_id, "ERROR", 0.0, f"old text found {text.count(old)} times in {rtl_file}"
    target.write_text(text.replace(old, new))
    stem, task = job_name.split(":")
    status, seconds, log_path, _ = run_task(FORMAL_DIR / f"{stem}.sby", task,
                                            bug_dir / "run", rtl_copy, timeout)
    return bug_id, status, seconds, str(log_path)


def run_bugs(args, build_dir):
    bugs = [bug for bug in read_bugs(FORMAL_DIR / "bugs.tsv")
            if not args.only or any(re.fullmatch(pattern, bug[0]) for pattern in args.only)]
    if not bugs:
        print("no deliberate bug selected")
        return 1
    outcome = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for bug_id, status, seconds, where in pool.map(lambda bug: run_bug(bug, build_dir,
                                                                           args.timeout), bugs):
            # a deliberate bug counts as caught only when its proof fails
            verdict = "caught" if status == "FAIL" else "missed"
            outcome.append(verdict == "caught")
            print(f"{verdict:7s} bug {bug_id:3s} proof {status:8s} {seconds:7.1f} s  {where}",
                  flush=True)
    print(f"deliberate bugs: {sum(outcome)} caught, {len(outcome) - sum(outcome)} missed")
    return 0 if outcome and all(outcome) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per task")
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--only", nargs="*",
                        help="regular expressions of task names, or of bug numbers with --bugs")
    parser.add_argument("--bugs", action="store_true", help="run the deliberate test bugs")
    args = parser.parse_args()
    if shutil.which("sby") is None:
        print("FAIL: sby not found")
        return 1
    build_dir = Path(args.build_dir).resolve() / "formal"
    build_dir.mkdir(parents=True, exist_ok=True)
    return run_bugs(args, build_dir) if args.bugs else run_proofs(args, build_dir)


if __name__ == "__main__":
    sys.exit(main())
