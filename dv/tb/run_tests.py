#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

TIMEOUT_SECONDS = 3000


def read_list(path):
    runs = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) < 2 or not fields[1].isdigit():
                sys.exit(f"{path}:{number}: expected a name, a seed and plusargs")
            runs.append((fields[0], int(fields[1]), fields[2:]))
    return runs


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"{path}:{number}: a known failing test needs a reason")
            known[fields[0]] = fields[1]
    return known


def run_one(sim, logs, name, seed, plusargs):
    label = f"{name}.{seed}"
    log_path = os.path.join(logs, label + ".log")
    command = [sim, f"+TEST={name}", f"+seed={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}"] + plusargs
    start = time.monotonic()
    result = run_command(command, log_path, name)
    return (name, label, *result, time.monotonic() - start)


def run_command(command, log_path, name):
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=TIMEOUT_SECONDS).returncode
        except subprocess.TimeoutExpired:
            return False, f"timed out after {TIMEOUT_SECONDS} s"
        except OSError as error:
            return False, f"cannot run the simulation: {error}"
    with open(log_path, errors="replace") as log:
        text = log.read()
    failed = re.search(r"^TEST FAILED \S+: (.*)$", text, re.M)
    if failed:
        return False, failed.group(1)
    if status != 0:
        errors = re.findall(r"^%Error.*$", text, re.M)
        return False, errors[0] if errors else f"exit status {status}"
    if not re.search(rf"^TEST PASSED {re.escape(name)}$", text, re.M):
        return False, "no result line"
    return True, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    os.makedirs(args.logs, exist_ok=True)
    runs = read_list(args.list)
    known = read_known(args.known)
    jobs = max(1, min(args.jobs, os.cpu_count() or 1))

    results = []
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = [pool.submit(run_one, args.sim, args.logs, *run) for run in runs]
        for future in futures:
            name, label, passed, reason, seconds = future.result()
            print(f"{'PASS' if passed else 'FAIL'} {label} ({seconds:.1f} s)"
                  + (f": {reason}" if reason else ""), flush=True)
            results.append((name, label, passed))

    failures = [(name, label) for name, label, passed in results if not passed]
    unexpected = [label for name, label in failures if name not in known]
    passing_known = sorted({name for name, label, passed in results if passed and name in known}
                           - {name for name, label in failures})
    if failures:
        print("failing: " + " ".join(label for name, label in failures))
    for name in passing_known:
        print(f"known failing test {name} passed")
    if not results:
        print("no tests were run")
    elif unexpected:
        print("not known failing: " + " ".join(unexpected))
    elif failures:
        print("every failure is listed as known failing")
    passed = len(results) - len(failures)
    print(f"{passed} passed, {len(failures)} failed")
    return 0 if results and not unexpected else 1


if __name__ == "__main__":
    sys.exit(main())
