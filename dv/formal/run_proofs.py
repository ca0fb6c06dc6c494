#!/usr/bin/env python3

import configparser
import glob
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
OUT = os.path.join("build", "formal")
JOBS = int(os.environ.get("FORMAL_JOBS", "4"))
TIME_LIMIT = int(os.environ.get("FORMAL_TIME_LIMIT", "240"))


# SBY SECTIONS
def sections(path):
    found = {}
    name = None
    with open(path) as text:
        for line in text:
            match = re.match(r"\[(\w+)\]", line.strip())
            if match:
                name = match.group(1)
                found[name] = []
            elif name and line.strip() and not line.lstrip().startswith("#"):
                found[name].append(line.strip())
    return found


def describe(path):
    found = sections(path)
    options = dict(line.split(None, 1) for line in found.get("options", []))
    mode = options.get("mode", "")
    engines = found.get("engines", [])
    if mode not in ("prove", "bmc", "cover") or len(engines) != 1:
        raise ValueError(f"{path}: needs one engine and mode prove, bmc or cover")
    engine = engines[0]
    # A prove with smtbmc is k-induction, which decides the property for every depth.
    if mode == "prove":
        reach = "unbounded"
    else:
        reach = f"{mode} depth {options.get('depth', '20')}"
    return engine, reach


# ONE PROOF
def run(path):
    name = os.path.splitext(os.path.basename(path))[0]
    start = time.time()
    try:
        engine, reach = describe(path)
    except ValueError as error:
        return name, "-", "-", f"ERROR ({error})", 0
    work = os.path.join(OUT, name)
    log = os.path.join(OUT, f"{name}.log")
    status = "ERROR"
    try:
        with open(log, "w") as out:
            job = subprocess.Popen(["sby", "-f", "-d", work, path], cwd=ROOT, stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
            try:
                returncode = job.wait(timeout=TIME_LIMIT)
            except subprocess.TimeoutExpired:
                # sby leaves its solvers running when only sby itself is stopped
                os.killpg(job.pid, signal.SIGTERM)
                job.wait()
                raise
        with open(log) as text:
            for line in text:
                match = re.search(r"DONE \((\w+), rc=(\d+)\)", line)
                if match:
                    status = match.group(1)
        if status == "PASS" and returncode != 0:
            status = f"ERROR (rc {returncode})"
    except subprocess.TimeoutExpired:
        status = f"TIMEOUT ({TIME_LIMIT} s)"
    return name, engine, reach, status, time.time() - start


def main():
    os.chdir(ROOT)
    os.makedirs(OUT, exist_ok=True)
    wanted = sys.argv[1:]
    paths = sorted(glob.glob(os.path.join("dv", "formal", "*.sby")))
    if wanted:
        paths = [p for p in paths if os.path.splitext(os.path.basename(p))[0] in wanted]
        missing = set(wanted) - {os.path.splitext(os.path.basename(p))[0] for p in paths}
        if missing:
            print(f"no proof named {' '.join(sorted(missing))}")
            return 1
    if not paths:
        print("no proofs found")
        return 1
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        results = list(pool.map(run, paths))
    failed = 0
    for name, engine, reach, status, seconds in results:
        print(f"{name:32} {engine:16} {reach:16} {status:8} {seconds:6.1f} s")
        if status != "PASS":
            failed += 1
    print(f"formal: {len(results) - failed} passed, {failed} failed (logs in {OUT})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
