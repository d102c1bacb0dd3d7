#!/usr/bin/env python3
# Runs the project's checks from the repository root: tests, lint and elaboration.
#
# Tests are registered in a tests.txt in the folder that holds them; every
# dv/**/tests.txt is read. Each line that is not blank or a # comment is
#
#   <name> <filelist.f> <top-module> <seeds, comma-separated> [+plusarg ...] [known]
#
# The file list holds the RTL, the checkers and the testbench, with paths from
# the repository root; it may use -f for other lists, +incdir+, +define+ and
# C or C++ files for DPI-C. Seeds are positive integers, and every seed is a run
# that starts from its own random state. A trailing "known" marks a listed known
# issue: it runs and is reported, but its failure does not fail the run.
#
# A run passes only if the simulator exits with 0, the log holds the line
# "TEST PASSED" and no line reports FAIL, an error or a failed assertion. Every
# testbench must therefore print "TEST PASSED" as its last line before $finish.
#
# Lint and elaboration builds come from "// top: MODULE [options]" lines in the
# rtl/tbt_*.f lists, one build per line.

import argparse
import concurrent.futures
import os
import queue
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FAILURE_LINE = re.compile(
    r"\bFAIL(ED)?\b|\bERROR\b|\bError\b|\bFATAL\b|\bFatal\b|[Aa]ssertion (failed|failure)")
MACRO_DEFINE = "TBT_SYNTH_MACROS"
OPTIONS_WITH_VALUE = {"-I", "-D", "-U", "-G", "-y", "-v"}

print_lock = threading.Lock()


def say(line):
    with print_lock:
        print(line, flush=True)


class ListError(Exception):
    pass


# File lists

def strip_comment(line):
    line = line.split("//", 1)[0]
    if line.lstrip().startswith("#"):
        return ""
    return line


def read_list(path, options, files, seen, stack=()):
    path = Path(path)
    if not path.is_file():
        where = f" (named in {stack[-1]})" if stack else ""
        raise ListError(f"missing file list {path}{where}")
    if path in stack:
        raise ListError(f"file list {path} includes itself")
    words = shlex.split(" ".join(strip_comment(line) for line in path.read_text().splitlines()))
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            if index + 1 >= len(words):
                raise ListError(f"{word} without a file in {path}")
            name = words[index + 1]
            nested = path.parent / name if word == "-F" else Path(name)
            read_list(nested, options, files, seen, stack + (path,))
            index += 2
            continue
        if word in OPTIONS_WITH_VALUE and index + 1 < len(words):
            word = f"{word} {words[index + 1]}"
            index += 1
        if word.startswith(("+", "-")):
            if word not in options:
                options.append(word)
        else:
            if not Path(word).is_file():
                raise ListError(f"missing file {word} (named in {path})")
            if word not in seen:
                seen.add(word)
                files.append(word)
        index += 1


def flatten(list_path, out_path, extra_lists=()):
    """Writes one list without nesting or repeats; raises ListError on a missing file."""
    options, files, seen = [], [], set()
    for extra in extra_lists:
        read_list(extra, options, files, seen)
    read_list(list_path, options, files, seen)
    out_path.parent.mkdir(parents=True, exist_ok=True)
    out_path.write_text("\n".join(options + files) + "\n")
    return out_path


# Running commands

def run_command(command, log_path, timeout):
    """Runs one command with its output in log_path; returns (exit code or None on timeout, seconds)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + command + "\n")
        log.flush()
        process = subprocess.Popen(shlex.split(command), stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def fill(template, **values):
    return template.format(**values).strip()


def first_failure_line(log_path):
    passed = False
    failure = None
    for line in Path(log_path).read_text(errors="replace").splitlines()[1:]:
        if line.strip() == "TEST PASSED":
            passed = True
        elif failure is None and FAILURE_LINE.search(line):
            failure = line.strip()
    return passed, failure


def jobs_default():
    return os.cpu_count() or 1


# Tests

class Test:

    def __init__(self, source, number, words):
        if len(words) < 4:
            raise ListError(f"{source}:{number}: needs name, file list, top and seeds")
        self.name, self.filelist, self.top, seeds = words[:4]
        rest = words[4:]
        self.known = bool(rest) and rest[-1] == "known"
        if self.known:
            rest = rest[:-1]
        for word in rest:
            if not word.startswith("+"):
                raise ListError(f"{source}:{number}: {word} is not a plusarg or 'known'")
        # +post=SCRIPT runs "python3 SCRIPT RUN_DIR" after the simulator; the run passes only if
        # it exits 0. Every run gets +run_dir=FOLDER for its outputs.
        self.post = None
        for word in list(rest):
            if word.startswith("+post="):
                self.post = word[len("+post="):]
                rest.remove(word)
        self.plusargs = rest
        try:
            self.seeds = [int(seed) for seed in seeds.split(",")]
        except ValueError:
            raise ListError(f"{source}:{number}: seeds must be integers, not {seeds}")
        if not self.seeds or min(self.seeds) <= 0:
            raise ListError(f"{source}:{number}: seeds must be positive")
        self.source = f"{source}:{number}"
        self.error = None


def find_tests(lists):
    tests = []
    names = {}
    for path in lists:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            test = Test(path, number, words)
            if test.name in names:
                raise ListError(f"{test.source}: test {test.name} is also in {names[test.name]}")
            names[test.name] = test.source
            tests.append(test)
    return tests


def command_test(args):
    lists = [Path(name) for name in args.list] if args.list else sorted(Path("dv").glob("**/tests.txt"))
    tests = find_tests(lists)
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    extra_failure = re.compile(args.fail_pattern) if args.fail_pattern else None
    base = Path(args.build) / "tests" / args.sim

    # Tests with the same top and the same sources share one compile, in the folder of the first
    leaders = {}
    for test in tests:
        test.folder = base / test.name
        test.build_dir = test.folder
        try:
            test.files = flatten(Path(test.filelist), test.folder / "files.f")
        except ListError as error:
            test.error = str(error)
            continue
        key = (test.top, test.files.read_text())
        test.leader = leaders.setdefault(key, test)
        test.build_dir = test.leader.folder

    def compile_test(test):
        command = fill(args.compile, files=test.files, top=test.top, dir=test.folder,
                       name=test.name)
        code, _ = run_command(command, test.folder / "compile.log", args.compile_timeout)
        if code is None:
            test.error = f"compile timed out after {args.compile_timeout} s"
        elif code != 0:
            test.error = f"compile failed, see {test.folder / 'compile.log'}"

    # One run per seed; a result is (test, seed, passed, reason, log)
    def run(test, seed):
        if test.error:
            return test, seed, False, test.error, None
        log_path = test.folder / f"seed{seed}.log"
        run_dir = (test.folder / f"seed{seed}").resolve()
        run_dir.mkdir(parents=True, exist_ok=True)
        plusargs = test.plusargs + [f"+run_dir={run_dir}"]
        command = fill(args.run, files=test.files, top=test.top, dir=test.build_dir,
                       name=test.name, seed=seed, run_dir=run_dir, plusargs=" ".join(plusargs))
        code, seconds = run_command(command, log_path, args.timeout)
        if code is None:
            return test, seed, False, f"timed out after {args.timeout} s", log_path
        passed, failure = first_failure_line(log_path)
        if failure is None and extra_failure:
            for line in log_path.read_text(errors="replace").splitlines()[1:]:
                if extra_failure.search(line):
                    failure = line.strip()
                    break
        if code != 0:
            reason = f"exit {code}" + (f": {failure}" if failure else "")
            return test, seed, False, reason, log_path
        if failure:
            return test, seed, False, failure, log_path
        if not passed:
            return test, seed, False, "no TEST PASSED line", log_path
        if test.post:
            post_log = test.folder / f"seed{seed}.post.log"
            post_command = f"{shlex.quote(sys.executable)} {shlex.quote(test.post)} {shlex.quote(str(run_dir))}"
            post_code, _ = run_command(post_command, post_log, args.timeout)
            if post_code is None:
                return test, seed, False, f"post-check timed out after {args.timeout} s", post_log
            if post_code != 0:
                return test, seed, False, f"post-check exit {post_code}", post_log
        return test, seed, True, f"{seconds:.1f} s", log_path

    # Every run's outcome goes to results.txt, for readers of the run folders such as coverage
    # The runs of a compile start as soon as it ends, so the other runs go on during a long one
    results = queue.Queue()

    def run_into_results(test, seed):
        try:
            results.put(run(test, seed))
        except Exception as error:
            results.put((test, seed, False, f"runner error: {error}", None))

    def compile_then_run(leader, pool):
        try:
            compile_test(leader)
        except Exception as error:
            leader.error = f"runner error in compile: {error}"
        for test in followers[leader]:
            if not test.error and leader.error:
                test.error = leader.error
            for seed in test.seeds:
                pool.submit(run_into_results, test, seed)

    followers = {}
    for test in tests:
        group = test.leader if args.compile and not test.error else test
        followers.setdefault(group, []).append(test)

    counts = {"pass": 0, "fail": 0, "known_pass": 0, "known_fail": 0}
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for group, members in followers.items():
            if args.compile and not group.error:
                pool.submit(compile_then_run, group, pool)
            else:
                for test in members:
                    for seed in test.seeds:
                        pool.submit(run_into_results, test, seed)
        for _ in range(sum(len(test.seeds) for test in tests)):
            test, seed, passed, reason, log = results.get()
            where = f"; log {log}" if log else ""
            if test.known and passed:
                counts["known_pass"] += 1
                outcome = "KNOWN-PASS"
                say(f"KNOWN-PASS {test.name} {seed} {args.sim} (listed as a known issue, now passes)")
            elif test.known:
                counts["known_fail"] += 1
                outcome = "KNOWN-FAIL"
                say(f"KNOWN-FAIL {test.name} {seed} {args.sim} ({reason}{where})")
            elif passed:
                counts["pass"] += 1
                outcome = "PASS"
                say(f"PASS {test.name} {seed} {args.sim}")
            else:
                counts["fail"] += 1
                outcome = "FAIL"
                say(f"FAIL {test.name} {seed} {args.sim} ({reason}{where})")
            outcomes.append(f"{outcome} {test.name} {seed} {test.folder / f'seed{seed}'}\n")
    base.mkdir(parents=True, exist_ok=True)
    (base / "results.txt").write_text("".join(sorted(outcomes)))

    if counts["known_pass"] or counts["known_fail"]:
        say(f"known issues: {counts['known_fail']} failed, {counts['known_pass']} passed")
    ran = sum(counts.values())
    if ran == 0:
        say("no test ran")
        counts["fail"] += 1
    say(f"{counts['pass']} passed, {counts['fail']} failed")
    return 1 if counts["fail"] else 0


# Lint and elaboration builds

def find_builds(small_params, with_top_variants):
    builds = []
    for path in sorted(Path("rtl").glob("tbt_*.f")):
        tops = []
        for line in path.read_text().splitlines():
            match = re.match(r"\s*//\s*top:\s*(\S+)(.*)", line)
            if match:
                tops.append((match.group(1), match.group(2).split()))
        if not tops and path.name == "tbt_top.f":
            tops.append(("tbt_top", []))
        if path.name == "tbt_top.f" and with_top_variants:
            if small_params:
                tops.append(("tbt_top", small_params.split()))
            tops.append(("tbt_top", [f"+define+{MACRO_DEFINE}"]))
        for top, options in tops:
            label = top + (" " + " ".join(options) if options else "")
            slug = re.sub(r"[^A-Za-z0-9_.]+", "_", label).strip("_")
            builds.append({"list": path, "top": top, "options": options, "label": label,
                           "slug": slug})
    return builds


def run_builds(args, kind, builds, checks):
    base = Path(args.build) / kind

    # A result is (build, passed, reason, logs of the failed checks)
    def one(build):
        folder = base / build["slug"]
        macros = any(MACRO_DEFINE in option for option in build["options"])
        extra = [Path(args.macros)] if macros and args.macros else []
        try:
            files = flatten(build["list"], folder / "files.f", extra)
        except ListError as error:
            return build, False, str(error), []
        options = " ".join(shlex.quote(option) for option in build["options"])
        failures, logs = [], []
        for check in checks:
            name = Path(check.split()[0]).stem
            command = fill(check, files=files, top=build["top"], dir=folder, opts=options)
            log_path = folder / f"{name}.log"
            code, _ = run_command(command, log_path, args.timeout)
            if code is None:
                failures.append(f"{name} timed out after {args.timeout} s")
                logs.append(log_path)
            elif code != 0:
                failures.append(f"{name} failed")
                logs.append(log_path)
        return build, not failures, ", ".join(failures), logs

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for build, ok, reason, logs in pool.map(one, builds):
            if ok:
                passed += 1
                say(f"PASS {kind} {build['label']}")
                continue
            failed += 1
            say(f"FAIL {kind} {build['label']} ({reason})")
            for log in logs:
                say(f"  {log}:")
                lines = [line for line in log.read_text(errors="replace").splitlines()
                         if line.strip()][1:]
                for line in lines[:args.show]:
                    say("    " + line)
    if passed + failed == 0:
        say(f"no {kind} build found")
        failed += 1
    return passed, failed


def close(passed, failed):
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


# Every RTL file must come out of the formatter unchanged
def check_format(args):
    sources = sorted(Path("rtl").glob("*.sv"))
    if not sources:
        say("FAIL format: no RTL file found")
        return 0, 1
    base = Path(args.build) / "lint" / "format"
    base.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    for source in sources:
        log_path = base / f"{source.stem}.log"
        command = fill(args.format, file=shlex.quote(str(source)))
        code, _ = run_command(command, log_path, args.timeout)
        if code is None:
            reason = f"timed out after {args.timeout} s"
        elif code != 0:
            reason = "formatter failed"
        elif log_path.read_text(errors="replace").split("\n", 1)[-1] != source.read_text():
            reason = "formatter would change it"
        else:
            passed += 1
            continue
        failed += 1
        say(f"FAIL format {source} ({reason}, log {log_path})")
    say(f"format: {passed} of {len(sources)} RTL files unchanged by the formatter")
    return passed, failed


def command_lint(args):
    top_exists = Path("rtl/tbt_top.f").is_file()
    builds = find_builds(args.small, top_exists)
    passed, failed = run_builds(args, "lint", builds, args.check)
    if args.format:
        format_passed, format_failed = check_format(args)
        passed += format_passed
        failed += format_failed
    return close(passed, failed)


def command_elab(args):
    builds = find_builds("", False)
    if Path("rtl/tbt_top.f").is_file():
        builds = [build for build in builds if build["top"] == "tbt_top"]
    builds = [build for build in builds
              if not any(MACRO_DEFINE in option for option in build["options"])]
    return close(*run_builds(args, "elab", builds, args.check))


def command_flatten(args):
    try:
        flatten(Path(args.list), Path(args.out))
    except ListError as error:
        print(error, file=sys.stderr)
        return 1
    return 0


def main():
    os.chdir(ROOT)
    parser = argparse.ArgumentParser(description="Runs tests, lint and elaboration checks.")
    parser.add_argument("--build", default="build", help="build folder (default build)")
    parser.add_argument("-j", "--jobs", type=int, default=jobs_default(), help="parallel runs")
    commands = parser.add_subparsers(dest="command", required=True)

    test = commands.add_parser("test", help="run the registered tests")
    test.add_argument("--sim", required=True, help="simulator name, used in folders and reports")
    test.add_argument("--compile", default="", help="compile command, once per test")
    test.add_argument("--run", required=True, help="run command, once per seed")
    test.add_argument("--filter", help="regular expression on test names")
    test.add_argument("--list", action="append", help="only this tests.txt (repeatable)")
    test.add_argument("--timeout", type=int, default=600, help="seconds per run")
    test.add_argument("--compile-timeout", type=int, default=1200, help="seconds per compile")
    test.add_argument("--fail-pattern", help="further regular expression for failure lines")
    test.set_defaults(handler=command_test)

    for name, handler in (("lint", command_lint), ("elab", command_elab)):
        check = commands.add_parser(name, help=f"run the {name} builds")
        check.add_argument("--check", action="append", required=True,
                           help="command per build; {files} {top} {opts} {dir} are filled in")
        check.add_argument("--macros", help="file list of the macro models")
        check.add_argument("--small", default="", help="parameters of the small tbt_top build")
        check.add_argument("--format", help="formatter command printing {file} formatted")
        check.add_argument("--timeout", type=int, default=900, help="seconds per check")
        check.add_argument("--show", type=int, default=20, help="log lines shown on failure")
        check.set_defaults(handler=handler)

    flat = commands.add_parser("flatten", help="write a file list without nesting or repeats")
    flat.add_argument("list")
    flat.add_argument("out")
    flat.set_defaults(handler=command_flatten)

    args = parser.parse_args()
    try:
        return args.handler(args)
    except ListError as error:
        say(f"FAIL {args.command} ({error})")
        say("0 passed, 1 failed")
        return 1


if __name__ == "__main__":
    sys.exit(main())
