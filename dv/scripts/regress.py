#!/usr/bin/env python3
"""Run cocotb benches on the simulator, many simulations at once, and sum up."""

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


STARTED = re.compile(r"\brunning \S+\.(\w+) \(\d+/\d+\)")
ENDED = re.compile(r"\b\S+\.(\w+) (passed|failed)\b|\bskipping \S+\.(\w+)\b")
COLOUR = re.compile(r"\x1b\[[0-9;]*m")


def log_progress(text):
    """Tests that the log shows started, in order, and those it shows ended."""
    text = COLOUR.sub("", text)
    started = [match.group(1) for match in STARTED.finditer(text)]
    ended = {match.group(1) or match.group(3) for match in ENDED.finditer(text)}
    return started, ended


def simulate(args, run, tests, test_filter):
    """Run the tests in one simulation, each allowed the time limit from its own start."""
    build = Path(args.build)
    results = build.resolve() / f"{run}.xml"
    log = build / f"{run}.log"
    results.unlink(missing_ok=True)

    python_path = [str(Path(args.source or args.bench).resolve()), str(Path("dv").resolve()),
                   os.environ.get("PYTHONPATH", "")]
    env = dict(os.environ,
               COCOTB_TEST_MODULES=args.module,
               COCOTB_TOPLEVEL=args.toplevel,
               COCOTB_RANDOM_SEED=str(args.seed),
               COCOTB_RESULTS_FILE=str(results),
               PYTHONUNBUFFERED="1",
               PYTHONPATH=os.pathsep.join(part for part in python_path if part))
    env.pop("COCOTB_TESTCASE", None)
    env.pop("COCOTB_TEST_FILTER", None)
    if test_filter:
        env["COCOTB_TEST_FILTER"] = test_filter

    # The limit restarts whenever the log shows the next test starting, so that a hang in one
    # test is cut off after the limit however many tests ran before it.
    with log.open("w") as output:
        process = subprocess.Popen(args.command, shell=True, env=env, stdin=subprocess.DEVNULL,
                                   stdout=output, stderr=subprocess.STDOUT, start_new_session=True)
        status = None
        seen = 0
        deadline = time.monotonic() + args.timeout
        while status is None:
            try:
                status = process.wait(timeout=2)
            except subprocess.TimeoutExpired:
                started, _ = log_progress(log.read_text(errors="replace"))
                if len(started) > seen:
                    seen = len(started)
                    deadline = time.monotonic() + args.timeout
                if time.monotonic() > deadline:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    break

    progress = log_progress(log.read_text(errors="replace"))
    return status, results.exists(), evaluate(tests, results, status, log, args.timeout, progress)


def evaluate(tests, results, status, log, timeout, progress):
    """Map each test to (state, detail), and name the tests that never started.

    Every way of not finishing is a failure of the test that was running. The tests after it
    did not run, and are left for a fresh simulation.
    """
    started, ended = progress
    ended_here = f"timed out after {timeout:g} s" if status is None else f"simulator exit status {status}"
    running = next((test for test in reversed(started) if test not in ended), None)
    if status is None and running is None and started:
        running = started[-1]
    outcome = {}
    try:
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError):
        cases = []

    for case in cases:
        name = case.get("name")
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is not None and problem.get("type") == "SimFailure":
            if name.split("/")[0] in started:
                outcome[name] = ("fail", f"the simulation ended in this test, see {log}")
        elif problem is not None:
            message = (problem.get("message") or problem.get("type") or "failed").strip()
            outcome[name] = ("fail", message.splitlines()[0][:200] if message else "failed")
        elif case.find("skipped") is not None:
            outcome[name] = ("skip", "")
        else:
            outcome[name] = ("pass", "")

    # Without a results file the log tells which tests ended and how.
    if not cases:
        text = COLOUR.sub("", log.read_text(errors="replace")) if log.exists() else ""
        for match in ENDED.finditer(text):
            if match.group(3):
                outcome[match.group(3)] = ("skip", "")
            elif match.group(2) == "passed":
                outcome[match.group(1)] = ("pass", "")
            else:
                outcome[match.group(1)] = ("fail", f"failed before the simulation ended, see {log}")
    if running is not None and running not in outcome:
        outcome[running] = ("fail", f"{ended_here} in this test, see {log}")

    reported = {name.split("/")[0] for name in outcome}
    unstarted = [test for test in tests if test not in reported and test not in started]
    for test in tests:
        if test not in reported and test not in unstarted:
            outcome[test] = ("fail", f"absent from the results, {ended_here}, see {log}")

    # With nothing started at all, a fresh simulation would end alike.
    if not started:
        for test in unstarted:
            outcome[test] = ("fail", f"no test started, {ended_here}, see {log}")
        unstarted = []

    clean = status == 0 or any(state == "fail" for state, _ in outcome.values())
    if not clean:
        outcome[f"({log.stem} run)"] = ("fail", f"{ended_here} although no test failed, see {log}")
    return outcome, unstarted


def run(args):
    bench = Path(args.bench).name
    source = args.source or args.bench
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    try:
        expected = bench_tests(source, args.module)
        missing = f"no cocotb test found in {args.module} of {source}"
    except (OSError, SyntaxError) as error:
        expected, missing = [], f"cannot read {args.module} of {source}: {error}"
    known = [test for (name, test) in read_known(args.known) if name == bench and test in expected]

    # Known-issue tests run alone, so that one that stops the simulation takes no other test with it.
    if args.testcase:
        chosen = args.testcase.split(",")
        chosen = [test for test in expected if test in chosen] + [test for test in chosen if test not in expected]
    else:
        chosen = expected
    together = [test for test in chosen if test not in known]
    runs = [("results", together)] if together else []
    runs += [(f"known-{test}", [test]) for test in chosen if test in known]

    outcome = {}
    endings = {}
    for run_name, tests in runs:
        # A simulation that ended early is started again with the tests that had not begun.
        attempt = 0
        while tests:
            name = run_name if attempt == 0 else f"{run_name}-again{attempt}"
            status, has_results, (result, tests) = simulate(args, name, tests, name_filter(tests))
            endings[name] = {"status": status, "results": has_results}
            outcome.update(result)
            failed = sum(state == "fail" for state, _ in result.values())
            again = f", {len(tests)} not started and run again" if tests else ""
            print(f"{bench}: {len(result) - failed} of {len(result)} passed{again}, log {build / name}.log")
            attempt += 1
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
    bench = path.parent.name
    settings["source"] = settings.get("source") or f"dv/{bench}"
    return settings


def run_test(build, known, bench, settings, name, tests):
    """Run a list of tests of a bench in one simulation, in a folder of that name."""
    started = time.monotonic()
    folder = build / bench / "tests" / name
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "outcome.json").unlink(missing_ok=True)
    command = [sys.executable, str(Path(__file__).resolve()), "run",
               "--bench", f"dv/{bench}", "--source", settings.get("source", f"dv/{bench}"),
               "--module", settings["module"],
               "--toplevel", settings["toplevel"], "--seed", settings["seed"],
               "--known", known, "--timeout", settings["timeout"], "--testcase", ",".join(tests),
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


def listed_tests(bench, tests, settings):
    """The tests of a bench that names the ones it runs, and a fault for each test that its
    lists leave unplaced or name wrongly.

    A bench that takes its tests from another bench's module (source) may name the tests it
    runs (tests) and those it leaves out (leftout), and every test of the module must be in
    exactly one of the two lists, so that a test added later is placed on purpose.
    """
    run_list = settings.get("tests", "").split()
    left_out = settings.get("leftout", "").split()
    if not run_list and not left_out:
        return tests, {}
    where = f"dv/{bench}/bench.mk"
    faults = {}
    for test in tests:
        if test not in run_list and test not in left_out:
            faults[f"({test})"] = ["fail", f"a test of {settings['source']} that {where} neither "
                                           f"runs nor leaves out"]
    for test in sorted(set(run_list) & set(left_out)):
        faults[f"({test})"] = ["fail", f"both run and left out in {where}"]
    for test in sorted(set(run_list + left_out) - set(tests)):
        faults[f"({test})"] = ["fail", f"named in {where} but not a test of {settings['source']}"]
    return [test for test in tests if test in run_list and test not in left_out], faults


def simulations(bench, tests, alone, known, group):
    """Split the tests of a bench into simulations, as (folder name, tests).

    Tests named alone and known issues get a simulation each. The others are dealt in turn
    into simulations of at most group tests, so that neighbours in the file, which are often
    alike in length, land in different ones.
    """
    single = [test for test in tests if group <= 1 or test in alone or (bench, test) in known]
    shared = [test for test in tests if test not in single]
    count = -(-len(shared) // max(1, group))
    runs = [shared[index::count] for index in range(count)] + [[test] for test in single]
    return [(tests[0] if len(tests) == 1 else f"shared-{index + 1}", tests) for index, tests in enumerate(runs)]


def run_benches(build, benches, jobs, known, testcase=None, setup=None, group=1, only=None):
    """Run the tests of each bench, group to a simulation, up to jobs simulations at once.

    Where only maps a bench to some of its tests, just those run. A testcase is a test name or
    a comma-separated list of them, and each bench runs those of its own tests that the list
    names, in simulations named like any others, so that the list never becomes a folder name.

    Benches are set up one after another, those that took longest in the last run here or
    have the longest time limit first, and the tests of a bench start as soon as it is set up.
    Within a bench the simulations whose tests took longest last time start first.
    """
    durations_file = build / "durations.json"
    try:
        durations = json.loads(durations_file.read_text())
    except (OSError, ValueError):
        durations = {}
    known_tests = read_known(known)

    def previous(bench, tests=None):
        return sum(seconds for name, seconds in durations.items()
                   if name.split()[0] == bench and (tests is None or name.split()[1] in tests))

    outcomes = defaultdict(lambda: {"expected": [], "runs": {}, "tests": {}})

    def run_one(bench, settings, name, tests):
        outcome, detail, seconds = run_test(build, known, bench, settings, name, tests)
        label = name if tests == [name] else f"{name} ({len(tests)} tests)"
        if outcome is None:
            print(f"{bench} {label}: did not finish in {seconds:.0f} s", flush=True)
        else:
            failed = sum(state == "fail" for state, _ in outcome["tests"].values())
            result = f"{failed} failed" if failed else "passed"
            print(f"{bench} {label}: {result} in {seconds:.0f} s", flush=True)
        return outcome, detail, seconds

    named = [name for name in testcase.split(",") if name] if testcase else []
    found = set()
    left_out = {}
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
            modules = f"{settings['module']} of {settings['source']}"
            try:
                tests = bench_tests(settings["source"], settings["module"])
            except (OSError, SyntaxError) as error:
                tests = []
                print(f"{bench}: cannot read {modules}: {error}")
            tests, faults = listed_tests(bench, tests, settings)
            outcomes[bench]["tests"].update(faults)
            for test in settings.get("leftout", "").split():
                left_out.setdefault(test, f"dv/{bench}/bench.mk")
            alone = set(settings.get("alone", "").split())
            for test in sorted(alone - set(tests)):
                outcomes[bench]["tests"][f"({test})"] = [
                    "fail", f"named to run alone in dv/{bench}/bench.mk but not a test of {modules}"]
            outcomes[bench]["defined"] = tests
            if named:
                found.update(set(named) & set(tests))
                tests = [test for test in named if test in tests]
                if not tests:
                    continue
            if only and only.get(bench):
                for test in sorted(set(only[bench]) - set(tests)):
                    outcomes[bench]["tests"][f"({test})"] = ["fail", f"named but not a test of {modules}"]
                tests = [test for test in only[bench] if test in tests]
            if not tests:
                outcomes[bench]["tests"]["(module)"] = ["fail", f"no cocotb test in {modules}"]
                continue
            size = int(settings["group"]) if group > 1 and settings.get("group") else group
            runs = simulations(bench, tests, alone, known_tests, size)
            runs.sort(key=lambda run: previous(bench, run[1]), reverse=True)
            futures += [(bench, name, tests, pool.submit(run_one, bench, settings, name, tests))
                        for name, tests in runs]

        # A name that no bench holds fails once, under the first bench given.
        strays = [name for name in named if name not in found]
        if strays and benches:
            where = " or ".join(f"dv/{bench}" for bench in benches)
            for name in strays:
                detail = f"left out in {left_out[name]}" if name in left_out else f"not a test of {where}"
                outcomes[benches[0]]["tests"][f"({name})"] = ["fail", f"named but {detail}"]

        for bench, name, tests, future in futures:
            outcome, detail, seconds = future.result()
            gathered = outcomes[bench]
            gathered["expected"] += tests
            for test in tests:
                durations[f"{bench} {test}"] = round(seconds / len(tests), 1)
            if outcome is None:
                for test in tests:
                    gathered["tests"][test] = ["fail", f"the run did not finish: {detail[-200:]}"]
                continue
            gathered["runs"][name] = outcome["runs"]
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
    run_benches(build, args.benches, args.jobs, args.known, args.testcase, group=args.group)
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
            if name == bench and test not in outcome.get("defined", outcome["expected"]):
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
    bench.add_argument("--source", help="folder of the test modules, the bench's own by default")
    bench.add_argument("--module", required=True)
    bench.add_argument("--toplevel", required=True)
    bench.add_argument("--seed", type=int, required=True)
    bench.add_argument("--known", required=True)
    bench.add_argument("--timeout", type=float, required=True)
    bench.add_argument("--testcase", help="test, or comma-separated tests, to run")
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
    everything.add_argument("--group", type=int, default=1, help="most tests in one simulation")
    everything.add_argument("--pytest", help="folder of Python unit tests to run first")
    everything.add_argument("--pytest-name", default="model")
    everything.add_argument("benches", nargs="*")
    args = parser.parse_args()
    actions = {"run": run, "report": report, "test": test}
    return actions[args.action](args)


if __name__ == "__main__":
    sys.exit(main())
