#!/usr/bin/env python3
# ============================================================================
# run.py : cocotb suite runner
# ============================================================================

import argparse
import concurrent.futures
import fnmatch
import os
import re
import signal
import subprocess
import sys
import time
import tomllib
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SUITE_DIR = ROOT / "dv" / "suites"
SIMULATORS = ("sim", "verilator")
REQUIRED_KEYS = {"toplevel", "filelists", "module", "seed"}
OPTIONAL_KEYS = {
    "sources",
    "testcases",
    "simulators",
    "defines",
    "parameters",
    "timeout_s",
    "random_init",
    "expect_fail",
    "verilator_opt",
}
DEFAULT_TIMEOUT_S = 300


@dataclass
class Result:
    verdict: str
    name: str
    detail: str = ""


@dataclass
class Job:
    suite: str
    simulator: str
    config: dict
    modules: list
    module_paths: list
    results: list = field(default_factory=list)
    log: Path = None


# ============================================================================
# Suite files
# ============================================================================
def as_pairs(value):
    if isinstance(value, dict):
        return [f"{key}={item}" for key, item in value.items()]
    return [str(item) for item in value]


def load_suite(path):
    with open(path, "rb") as handle:
        config = tomllib.load(handle)

    unknown = set(config) - REQUIRED_KEYS - OPTIONAL_KEYS
    missing = REQUIRED_KEYS - set(config)
    if unknown or missing:
        raise ValueError(f"unknown keys {sorted(unknown)}, missing keys {sorted(missing)}")

    config.setdefault("simulators", ["sim"])
    if not set(config["simulators"]) <= set(SIMULATORS):
        raise ValueError(f"simulators must be taken from {list(SIMULATORS)}")
    if not re.fullmatch(r"(-O[0-3sg])?", config.get("verilator_opt", "")):
        raise ValueError("verilator_opt must be one of -O0 to -O3, -Os or -Og")
    if not isinstance(config["seed"], int) or config["seed"] < 1:
        raise ValueError("seed must be a positive integer")
    for entry in config.get("expect_fail", []):
        if not entry.get("test") or not entry.get("reason"):
            raise ValueError("every expect_fail entry needs a test and a reason")
    for name in config["filelists"] + config.get("sources", []):
        if not (ROOT / name).is_file():
            raise ValueError(f"no file {name}")
    return config


def test_modules(config):
    modules = config["module"]
    names = []
    paths = []
    for module in [modules] if isinstance(modules, str) else modules:
        if module.endswith(".py"):
            path = (ROOT / module).resolve()
            if not path.is_file():
                raise ValueError(f"no test module {module}")
            paths.append(str(path.parent))
            names.append(path.stem)
        else:
            names.append(module)
    return names, paths


# ============================================================================
# One suite on one simulator
# ============================================================================
def make_command(job, args):
    config = job.config
    seed = args.seed or config["seed"]
    random_init = args.random_init or config.get("random_init", False)
    return [
        "make",
        "--no-print-directory",
        "-f",
        str(ROOT / "tools" / "tools.mk"),
        "cocotb-run",
        f"SIM={job.simulator}",
        f"SIM_DIR={job.log.parent}",
        f"PYTHON={sys.executable}",
        f"TOPLEVEL={config['toplevel']}",
        f"FILELISTS={' '.join(config['filelists'])}",
        f"SOURCES={' '.join(config.get('sources', []))}",
        f"DEFINES={' '.join(as_pairs(config.get('defines', [])))}",
        f"PARAMETERS={' '.join(as_pairs(config.get('parameters', {})))}",
        f"TEST_MODULES={','.join(job.modules)}",
        f"SEED={seed}",
        f"RANDOM_INIT={int(bool(random_init))}",
        f"VERILATOR_OPT_FAST={config.get('verilator_opt', '')}",
    ]


def environment(job):
    config = job.config
    env = dict(os.environ)
    paths = [str(ROOT)] + job.module_paths + [env.get("PYTHONPATH", "")]
    env["PYTHONPATH"] = os.pathsep.join(paths).rstrip(os.pathsep)
    env["PYTHONPYCACHEPREFIX"] = str(ROOT / "build" / "pycache")
    env.pop("COCOTB_TEST_FILTER", None)
    env.pop("COCOTB_TESTCASE", None)
    if config.get("testcases"):
        names = "|".join(re.escape(name) for name in config["testcases"])
        env["COCOTB_TEST_FILTER"] = rf"\.({names})$"
    return env


def run_job(job, args):
    folder = ROOT / "build" / "sim" / job.suite / job.simulator
    folder.mkdir(parents=True, exist_ok=True)
    job.log = folder / "run.log"
    results_file = folder / "results.xml"
    results_file.unlink(missing_ok=True)
    timeout = job.config.get("timeout_s", DEFAULT_TIMEOUT_S)

    # Own process group, so a time-out takes down the simulator as well.
    with open(job.log, "w") as log:
        process = subprocess.Popen(
            make_command(job, args),
            cwd=ROOT,
            env=environment(job),
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop(process)
            job.results.append(Result("FAIL", "(run)", f"timed out after {timeout} s"))
            return job

    job.results = read_results(results_file, job.config, job.simulator)
    if not job.results:
        job.results.append(Result("FAIL", "(run)", f"no test results, exit status {status}"))
        return job

    found = {result.name.rsplit(".", 1)[-1] for result in job.results}
    for name in job.config.get("testcases", []):
        if name not in found:
            job.results.append(Result("FAIL", name, "listed in testcases but not run"))
    for name in expected_failures(job.config, job.simulator):
        if name not in found:
            job.results.append(Result("FAIL", name, "listed in expect_fail but not run"))
    if status != 0 and not any(result.verdict in ("FAIL", "XFAIL") for result in job.results):
        job.results.append(Result("FAIL", "(run)", f"exit status {status} after every test passed"))
    return job


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait(timeout=10)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
    except ProcessLookupError:
        process.wait()


def expected_failures(config, simulator):
    return {
        entry["test"]: entry["reason"]
        for entry in config.get("expect_fail", [])
        if simulator in entry.get("simulators", SIMULATORS)
    }


def read_results(path, config, simulator):
    try:
        tree = ElementTree.parse(path)
    except (OSError, ElementTree.ParseError):
        return []

    expected = expected_failures(config, simulator)
    results = []
    for case in tree.iter("testcase"):
        name = f"{case.get('classname', '').rsplit('.', 1)[-1]}.{case.get('name')}"
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        reason = expected.get(case.get("name"))
        if case.find("skipped") is not None:
            results.append(Result("FAIL", name, "skipped, which is no pass"))
        elif problem is None and reason is None:
            results.append(Result("PASS", name, f"{float(case.get('time', 0)):.1f} s"))
        elif problem is None:
            results.append(Result("XPASS", name, "passed, but listed as an expected failure"))
        else:
            message = (problem.get("message") or problem.get("type") or "").split("\n")[0]
            first = message.split(". ")[0][:120]
            results.append(Result("XFAIL" if reason else "FAIL", name, reason or first))
    return results


# ============================================================================
# Order
# ============================================================================
def build_key(job):
    config = job.config
    return (
        job.simulator,
        config["toplevel"],
        tuple(config["filelists"]),
        tuple(config.get("sources", [])),
        tuple(as_pairs(config.get("defines", []))),
        tuple(as_pairs(config.get("parameters", {}))),
        config.get("verilator_opt", ""),
    )


def builds_first(jobs):
    """Starts one job of every distinct model before the jobs that repeat a build.

    A suite that compiles the same model as an earlier one then finds its
    objects in the compiler cache, instead of compiling them alongside."""
    seen = set()
    first = []
    repeats = []
    for job in jobs:
        key = build_key(job)
        (repeats if key in seen else first).append(job)
        seen.add(key)
    return first + repeats


# ============================================================================
# Command line
# ============================================================================
def select_suites(folder, patterns):
    files = sorted(folder.glob("*.toml"))
    if not patterns:
        return files, []
    unmatched = [pattern for pattern in patterns if not fnmatch.filter([path.stem for path in files], pattern)]
    chosen = [path for path in files if any(fnmatch.fnmatch(path.stem, pattern) for pattern in patterns)]
    return chosen, unmatched


def main():
    parser = argparse.ArgumentParser(description="Run the cocotb suites of dv/suites.")
    parser.add_argument("--suite", action="append", default=[], help="suite name or glob, repeatable")
    parser.add_argument("--sim", choices=SIMULATORS, help="run only on this simulator")
    parser.add_argument("-j", type=int, default=2, help="suites run in parallel (2)")
    parser.add_argument("--seed", type=int, help="seed for every suite instead of its own")
    parser.add_argument("--random-init", action="store_true", help="random start state in every suite")
    parser.add_argument("--suite-dir", type=Path, default=SUITE_DIR, help="folder of suite files (dv/suites)")
    args = parser.parse_args()
    if args.seed is not None and args.seed < 1:
        parser.error("--seed must be a positive integer")

    failed = 0
    files, unmatched = select_suites(args.suite_dir.resolve(), args.suite)
    for pattern in unmatched:
        print(f"FAIL   {pattern}: no such suite")
        failed += 1
    if not files and not unmatched:
        print(f"FAIL   no suite in {args.suite_dir}")
        failed += 1

    # configuration errors fail their suite alone
    jobs = []
    for path in files:
        try:
            config = load_suite(path)
            modules, module_paths = test_modules(config)
        except (ValueError, TypeError, KeyError, tomllib.TOMLDecodeError) as error:
            print(f"FAIL   {path.stem}: {error}")
            failed += 1
            continue
        simulators = [args.sim] if args.sim else config["simulators"]
        if args.sim and args.sim not in config["simulators"]:
            print(f"note   {path.stem} does not run on {args.sim}")
        jobs += [
            Job(path.stem, name, config, modules, module_paths)
            for name in simulators
            if name in config["simulators"]
        ]

    jobs = builds_first(jobs)
    passed = 0
    expected_failures = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j)) as pool:
        for future in concurrent.futures.as_completed([pool.submit(run_job, job, args) for job in jobs]):
            job = future.result()
            label = f"{job.suite}/{job.simulator}"
            for result in job.results:
                print(f"{result.verdict:6} {label:28} {result.name:40} {result.detail}".rstrip())
            if any(result.verdict == "FAIL" for result in job.results):
                print(f"{'':6} {label:28} log: {job.log.relative_to(ROOT)}")
            passed += sum(result.verdict in ("PASS", "XPASS") for result in job.results)
            failed += sum(result.verdict == "FAIL" for result in job.results)
            expected_failures += sum(result.verdict == "XFAIL" for result in job.results)
            sys.stdout.flush()

    print(f"{len(jobs)} runs in {time.monotonic() - start:.0f} s")
    if expected_failures:
        print(f"{expected_failures} expected failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
