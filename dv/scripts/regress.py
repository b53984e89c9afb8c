#!/usr/bin/env python3
"""Run cocotb benches on the simulator, one test to a simulation and many at once, and sum up."""

import argparse
import ast
import json
import os
import re
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

BUILD_HOLDER = [Path("build/test")]


def read_known(path):
    known = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: expected 'bench test reason', got '{line}'")
        known[(fields[0], fields[1])] = fields[2]
    return known


def is_test_decorator(node):
    if isinstance(node, ast.Call):
        node = node.func
    return ast.unparse(node) in ("cocotb.test", "test")


def test_functions(module_file):
    tree = ast.parse(module_file.read_text(), str(module_file))
    return [node.name for node in tree.body
            if isinstance(node, ast.AsyncFunctionDef)
            and any(is_test_decorator(decorator) for decorator in node.decorator_list)]


def bench_tests(bench, modules):
    """Test functions of a bench whose modules are given as a comma-separated list."""
    tests = []
    for module in modules.split(","):
        tests += test_functions(Path(bench) / f"{module}.py")
    return tests


def name_filter(names):
    return r"\.(" + "|".join(re.escape(name) for name in names) + r")(/|$)"


def simulate(args, run, tests, test_filter):
    build = Path(args.build)
    results = build.resolve() / f"{run}.xml"
    log = build / f"{run}.log"
    results.unlink(missing_ok=True)

    python_path = [str(Path(args.bench).resolve()), str(Path("dv").resolve()), os.environ.get("PYTHONPATH", "")]
    env = dict(os.environ,
               COCOTB_TEST_MODULES=args.module,
               COCOTB_TOPLEVEL=args.toplevel,
               COCOTB_RANDOM_SEED=str(args.seed),
               COCOTB_RESULTS_FILE=str(results),
               PYTHONPATH=os.pathsep.join(part for part in python_path if part))
    env.pop("COCOTB_TESTCASE", None)
    env.pop("COCOTB_TEST_FILTER", None)
    if test_filter:
        env["COCOTB_TEST_FILTER"] = test_filter

    with log.open("w") as output:
        process = subprocess.Popen(args.command, shell=True, env=env, stdin=subprocess.DEVNULL,
                                   stdout=output, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None

    return status, results.exists(), evaluate(tests, results, status, log, args.timeout)


def evaluate(tests, results, status, log, timeout):
    """Map each test to (state, detail); every way of not finishing is a failure."""
    ended = f"timed out after {timeout:g} s" if status is None else f"simulator exit status {status}"
    try:
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError):
        return {test: ("fail", f"no results, {ended}, see {log}") for test in tests}

    outcome = {}
    for case in cases:
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is not None and problem.get("type") == "SimFailure":
            outcome[case.get("name")] = ("fail", f"the simulation ended in or before this test, see {log}")
        elif problem is not None:
            message = (problem.get("message") or problem.get("type") or "failed").strip()
            outcome[case.get("name")] = ("fail", message.splitlines()[0][:200] if message else "failed")
        elif case.find("skipped") is not None:
            outcome[case.get("name")] = ("skip", "")
        else:
            outcome[case.get("name")] = ("pass", "")

    reported = {name.split("/")[0] for name in outcome}
    for test in tests:
        if test not in reported:
            outcome[test] = ("fail", f"absent from the results, the simulation ended early, see {log}")

    clean = status == 0 or any(state == "fail" for state, _ in outcome.values())
    if not clean:
        outcome[f"({log.stem} run)"] = ("fail", f"{ended} although no test failed, see {log}")
    return outcome


def run(args):
    bench = Path(args.bench).name
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    try:
        expected = bench_tests(args.bench, args.module)
        missing = f"no cocotb test found in {args.module} of {args.bench}"
    except (OSError, SyntaxError) as error:
        expected, missing = [], f"cannot read {args.module} of {args.bench}: {error}"
    known = [test for (name, test) in read_known(args.known) if name == bench and test in expected]

    # Known-issue tests run alone, so that one that stops the simulation takes no other test with it.
    if args.testcase:
        runs = [("results", [args.testcase], name_filter([args.testcase]))]
    else:
        main = [test for test in expected if test not in known]
        runs = [("results", main, f"^(?!.*{name_filter(known)})" if known else None)] if main else []
        runs += [(f"known-{test}", [test], name_filter([test])) for test in known]

    outcome = {}
    endings = {}
    for run_name, tests, test_filter in runs:
        status, has_results, result = simulate(args, run_name, tests, test_filter)
        endings[run_name] = {"status": status, "results": has_results}
        outcome.update(result)
        failed = sum(state == "fail" for state, _ in result.values())
        print(f"{bench}: {len(result) - failed} of {len(result)} passed, log {build / run_name}.log")
    if not expected:
        outcome["(module)"] = ("fail", missing)

    (build / "outcome.json").write_text(json.dumps({"expected": expected, "runs": endings, "tests": outcome}, indent=1))


def read_settings(path):
    """Settings of one bench, as its make rule wrote them: one 'key value' a line."""
    settings = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        settings[key] = value
    missing = {"module", "toplevel", "seed", "timeout", "command"} - set(settings)
    if missing:
        sys.exit(f"{path} lacks {', '.join(sorted(missing))}")
    return settings


def run_test(build, known, bench, settings, test):
    started = time.monotonic()
    folder = build / bench / "tests" / test
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "outcome.json").unlink(missing_ok=True)
    command = [sys.executable, str(Path(__file__).resolve()), "run",
               "--bench", f"dv/{bench}", "--module", settings["module"],
               "--toplevel", settings["toplevel"], "--seed", settings["seed"],
               "--known", known, "--timeout", settings["timeout"], "--testcase", test,
               "--build", str(folder), "--command", settings["command"]]
    result = subprocess.run(command, capture_output=True, text=True)
    outcome = folder / "outcome.json"
    seconds = time.monotonic() - started
    if result.returncode != 0 or not outcome.exists():
        return None, f"{result.stdout}{result.stderr}".strip(), seconds
    return json.loads(outcome.read_text()), "", seconds


def bench_timeout(bench):
    """The time limit that a bench's make fragment sets, or make's default."""
    fragment = Path("dv") / bench / "bench.mk"
    text = fragment.read_text() if fragment.exists() else ""
    match = re.search(r"^BENCH_TIMEOUT\s*:?=\s*(\d+)", text, re.MULTILINE)
    return float(match.group(1)) if match else 600.0


def run_benches(build, benches, jobs, known, testcase=None, setup=None):
    """Run every test of each bench in a simulation of its own, up to jobs at once.

    Benches are set up one after another, those that took longest in the last run here or
    have the longest time limit first, and the tests of a bench start as soon as it is set up.
    Within a bench the tests that took longest last time start first.
    """
    durations_file = build / "durations.json"
    try:
        durations = json.loads(durations_file.read_text())
    except (OSError, ValueError):
        durations = {}

    def previous(bench):
        return sum(seconds for name, seconds in durations.items() if name.split()[0] == bench)

    outcomes = defaultdict(lambda: {"expected": [], "runs": {}, "tests": {}})

    def run_one(bench, settings, test):
        outcome, detail, seconds = run_test(build, known, bench, settings, test)
        if outcome is None:
            print(f"{bench} {test}: did not finish in {seconds:.0f} s", flush=True)
        else:
            failed = any(state == "fail" for state, _ in outcome["tests"].values())
            print(f"{bench} {test}: {'failed' if failed else 'passed'} in {seconds:.0f} s", flush=True)
        return outcome, detail, seconds

    futures = []
    order = sorted(benches, key=lambda bench: (previous(bench), bench_timeout(bench)), reverse=True)
    with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for bench in order:
            settings_file = build / bench / "bench.txt"
            (build / bench / "outcome.json").unlink(missing_ok=True)
            if setup is not None:
                setup(bench)
            if not settings_file.exists():
                print(f"{bench}: not set up, so none of its tests ran", flush=True)
                continue
            settings = read_settings(settings_file)
            modules = f"{settings['module']} of dv/{bench}"
            try:
                tests = bench_tests(Path("dv") / bench, settings["module"])
            except (OSError, SyntaxError) as error:
                tests = []
                print(f"{bench}: cannot read {modules}: {error}")
            if testcase:
                tests = [test for test in tests if test == testcase] or [testcase]
            if not tests:
                outcomes[bench]["tests"]["(module)"] = ["fail", f"no cocotb test in {modules}"]
                continue
            tests.sort(key=lambda test: durations.get(f"{bench} {test}", 0.0), reverse=True)
            futures += [(bench, test, pool.submit(run_one, bench, settings, test)) for test in tests]

        for bench, test, future in futures:
            outcome, detail, seconds = future.result()
            gathered = outcomes[bench]
            gathered["expected"].append(test)
            durations[f"{bench} {test}"] = round(seconds, 1)
            if outcome is None:
                gathered["tests"][test] = ["fail", f"the run did not finish: {detail[-200:]}"]
                continue
            gathered["runs"][test] = outcome["runs"]
            gathered["tests"].update(outcome["tests"])
    for bench, gathered in outcomes.items():
        (build / bench / "outcome.json").write_text(json.dumps(gathered, indent=1))
    durations_file.write_text(json.dumps(durations, indent=1, sort_keys=True))


def run_pytest(build, folder, name):
    """Unit tests of a Python folder, read from pytest's results file into a bench outcome."""
    out = build / name
    out.mkdir(parents=True, exist_ok=True)
    results = (out / "results.xml").resolve()
    results.unlink(missing_ok=True)
    log = out / "results.log"
    with log.open("w") as output:
        status = subprocess.run([sys.executable, "-m", "pytest", folder, "-q", "-p", "no:cacheprovider",
                                 f"--junitxml={results}"], stdout=output, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL).returncode
    tests = {}
    try:
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError):
        cases = []
    for case in cases:
        test = f"{case.get('classname')}.{case.get('name')}"
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is not None:
            message = (problem.get("message") or "failed").strip().splitlines()
            tests[test] = ("fail", message[0][:200] if message else "failed")
        elif case.find("skipped") is not None:
            tests[test] = ("skip", "")
        else:
            tests[test] = ("pass", "")
    if not cases:
        tests["(pytest run)"] = ("fail", f"no results, pytest exit status {status}, see {log}")
    elif status != 0 and not any(state == "fail" for state, _ in tests.values()):
        tests["(pytest run)"] = ("fail", f"pytest exit status {status} although no test failed, see {log}")
    failed = sum(state == "fail" for state, _ in tests.values())
    print(f"{name}: {len(tests) - failed} of {len(tests)} unit tests passed, log {log}", flush=True)
    (out / "outcome.json").write_text(json.dumps({"expected": [], "runs": {}, "tests": tests}, indent=1))


def test(args):
    build = Path(args.build)
    BUILD_HOLDER[0] = build
    names = list(args.benches)
    if args.pytest:
        run_pytest(build, args.pytest, args.pytest_name)
        names.append(args.pytest_name)
    run_benches(build, args.benches, args.jobs, args.known, args.testcase)
    return report(argparse.Namespace(known=args.known, benches=names))


def report(args):
    known = read_known(args.known)
    passed = failed = skipped = known_failed = 0

    for bench in args.benches:
        path = BUILD_HOLDER[0] / bench / "outcome.json"
        if not path.exists():
            print(f"FAIL {bench}: the bench did not run")
            failed += 1
            continue
        outcome = json.loads(path.read_text())
        failures = {}
        for test, (state, detail) in sorted(outcome["tests"].items()):
            reason = known.get((bench, test)) or known.get((bench, test.split("/")[0]))
            if state == "pass":
                passed += 1
                if reason:
                    print(f"known issue now passes: {bench} {test} ({reason})")
            elif state == "skip":
                skipped += 1
            elif reason:
                known_failed += 1
                print(f"known issue: {bench} {test}: {reason}")
            else:
                failed += 1
                failures.setdefault(detail, []).append(test)

        # Tests that failed alike, as every test of a run that did not build, share one line.
        for detail, tests in failures.items():
            names = ", ".join(tests[:3]) + (f" and {len(tests) - 3} more" if len(tests) > 3 else "")
            print(f"FAIL {bench} {names}: {detail}")
        for (name, test), reason in known.items():
            if name == bench and test not in outcome["expected"]:
                print(f"known issue names no test of the bench: {bench} {test}")

    if passed + failed + known_failed == 0:
        print("no test ran")
        failed += 1
    print(f"known issues: {known_failed}")
    print(f"{passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="action", required=True)
    bench = commands.add_parser("run")
    bench.add_argument("--bench", required=True)
    bench.add_argument("--module", required=True)
    bench.add_argument("--toplevel", required=True)
    bench.add_argument("--seed", type=int, required=True)
    bench.add_argument("--known", required=True)
    bench.add_argument("--timeout", type=float, required=True)
    bench.add_argument("--testcase")
    bench.add_argument("--build", required=True)
    bench.add_argument("--command", required=True)
    summary = commands.add_parser("report")
    summary.add_argument("--known", required=True)
    summary.add_argument("benches", nargs="*")
    everything = commands.add_parser("test")
    everything.add_argument("--build", required=True)
    everything.add_argument("--jobs", type=int, required=True)
    everything.add_argument("--known", required=True)
    everything.add_argument("--testcase")
    everything.add_argument("--pytest", help="folder of Python unit tests to run first")
    everything.add_argument("--pytest-name", default="model")
    everything.add_argument("benches", nargs="*")
    args = parser.parse_args()
    actions = {"run": run, "report": report, "test": test}
    return actions[args.action](args)


if __name__ == "__main__":
    sys.exit(main())
