#!/usr/bin/env python3
# =============================================================================
# run_formal.py : runs the formal proofs and their planted faults
# =============================================================================
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FORMAL = os.path.join(ROOT, "dv", "formal")

# Folders copied for a fault run, so that the .sby paths stay valid
COPY_DIRS = ["rtl", os.path.join("dv", "formal")]


# -----------------------------------------------------------------------------
# Proof folders and their tasks
# -----------------------------------------------------------------------------
def find_proofs():
    proofs = []
    for name in sorted(os.listdir(FORMAL)):
        folder = os.path.join(FORMAL, name)
        if not os.path.isdir(folder) or name.startswith((".", "_")):
            continue
        sby_files = [f for f in os.listdir(folder) if f.endswith(".sby")]
        if len(sby_files) != 1:
            raise SystemExit(f"formal: {name} must hold exactly one .sby file, found {len(sby_files)}")
        proofs.append((name, sby_files[0]))
    return proofs


def read_options(sby_path):
    """Mode, depth and engine of each task, taken from the .sby text."""
    section = None
    tasks = []
    options = []
    engines = []
    with open(sby_path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            header = re.fullmatch(r"\[(\w+)\]", text)
            if header:
                section = header.group(1)
                continue
            if section == "tasks":
                tasks.append(text.split()[0])
            elif section == "options":
                options.append(text)
            elif section == "engines":
                engines.append(text)
    tasks = tasks or [""]

    def pick(lines, task):
        chosen = []
        for text in lines:
            match = re.match(r"([\w ]+):\s*(.*)", text)
            if match:
                if task in match.group(1).split():
                    chosen.append(match.group(2))
            else:
                chosen.append(text)
        return chosen

    result = {}
    for task in tasks:
        settings = dict(t.split(None, 1) for t in pick(options, task) if len(t.split(None, 1)) == 2)
        result[task] = {
            "mode": settings.get("mode", ""),
            "depth": settings.get("depth", "20"),
            "engine": " ".join(pick(engines, task)) or "?",
        }
    return result


# -----------------------------------------------------------------------------
# One sby run
# -----------------------------------------------------------------------------
def run_sby(folder, sby_file, task, workdir, timeout):
    command = ["sby", "-f", "-d", workdir, sby_file] + ([task] if task else [])
    os.makedirs(os.path.dirname(workdir), exist_ok=True)
    start = time.time()
    with open(workdir + ".log", "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", time.time() - start
    status_file = os.path.join(workdir, "status")
    status = "ERROR"
    if os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
        if words:
            status = words[0]
    return status, time.time() - start


def induction_start(workdir):
    """Last step that the induction had to assume, from the sby log."""
    log = os.path.join(workdir, "logfile.txt")
    if not os.path.exists(log):
        return None
    depth = None
    with open(log) as handle:
        for line in handle:
            match = re.search(r"induction: .*Trying induction in step (\d+)", line)
            if match:
                depth = match.group(1)
    return depth


def failed_properties(workdir):
    """Names of the assertions that a counterexample broke."""
    log = os.path.join(workdir, "logfile.txt")
    names = []
    if os.path.exists(log):
        with open(log) as handle:
            for line in handle:
                match = re.search(r"Assert failed in \S+: (\S+)", line)
                if match and match.group(1) not in names:
                    names.append(match.group(1))
    return names


def describe(status, options, workdir):
    mode, engine, depth = options["mode"], options["engine"], options["depth"]
    if mode in ("prove", "bmc"):
        word = {"PASS": "proved", "FAIL": "failed"}.get(status, "undecided")
        if status != "PASS":
            return word, f"{engine}, sby status {status}"
        if mode == "bmc":
            return word, f"{engine}, bounded to depth {depth}"
        if engine.startswith("smtbmc"):
            start = induction_start(workdir)
            length = int(depth) - int(start) if start else "unknown"
            return word, f"{engine}, depth {depth}, induction length {length}"
        return word, f"{engine}, unbounded"
    if mode == "cover":
        word = {"PASS": "reached", "FAIL": "unreached"}.get(status, "undecided")
        return word, f"{engine}, depth {depth}"
    return "undecided", f"unknown mode '{mode}'"


# -----------------------------------------------------------------------------
# Planted faults
# -----------------------------------------------------------------------------
def read_fault(path):
    fields = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            key, _, value = line.partition(":")
            fields[key.strip()] = value.strip()
    missing = [k for k in ("file", "old", "new") if k not in fields]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return fields


def plant_fault(name, fault, tree):
    if os.path.exists(tree):
        shutil.rmtree(tree)
    for sub in COPY_DIRS:
        shutil.copytree(os.path.join(ROOT, sub), os.path.join(tree, sub))
    target = os.path.join(tree, fault["file"])
    with open(target) as handle:
        text = handle.read()
    if text.count(fault["old"]) != 1:
        raise ValueError(f"{name}: old text occurs {text.count(fault['old'])} times in {fault['file']}")
    with open(target, "w") as handle:
        handle.write(text.replace(fault["old"], fault["new"]))
    return os.path.join(tree, "dv", "formal", name)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per sby run")
    parser.add_argument("--only", default="", help="run proof folders whose name contains this")
    args = parser.parse_args()

    for tool in ("sby", "yosys"):
        if shutil.which(tool) is None:
            print(f"formal: {tool} not found")
            return 1

    build = os.path.abspath(args.build)
    proofs = [p for p in find_proofs() if args.only in p[0]]
    if not proofs:
        print("formal: no proof folders found")
        return 1

    runs = []
    for name, sby_file in proofs:
        folder = os.path.join(FORMAL, name)
        tasks = read_options(os.path.join(folder, sby_file))
        for task, options in tasks.items():
            label = f"{name}/{task}" if task else name
            workdir = os.path.join(build, name, task or "proof")
            runs.append(("proof", label, folder, sby_file, task, options, workdir))

        fault_path = os.path.join(folder, "fault.txt")
        if not os.path.exists(fault_path):
            runs.append(("nofault", name, None, None, None, None, None))
            continue
        try:
            fault = read_fault(fault_path)
            copy = plant_fault(name, fault, os.path.join(build, name, "fault_tree"))
        except (ValueError, OSError) as error:
            runs.append(("badfault", name, str(error), None, None, None, None))
            continue
        # A fault may name the tasks it is run on, when the other tasks assume
        # what those tasks prove
        fault_tasks = fault.get("tasks", "").split()
        unknown = [t for t in fault_tasks if t not in tasks]
        if unknown:
            runs.append(("badfault", name, f"unknown task {', '.join(unknown)} in fault.txt", None, None, None, None))
            continue
        for task, options in tasks.items():
            if options["mode"] in ("prove", "bmc") and (not fault_tasks or task in fault_tasks):
                label = f"{name}/{task}" if task else name
                workdir = os.path.join(build, name, "fault_" + (task or "proof"))
                runs.append(("fault", label, copy, sby_file, task, options, workdir))

    def execute(run):
        kind, label, folder, sby_file, task, options, workdir = run
        if kind in ("nofault", "badfault"):
            return run, None, 0.0
        status, seconds = run_sby(folder, sby_file, task, workdir, args.timeout)
        return run, status, seconds

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for run, status, seconds in pool.map(execute, runs):
            kind, label, folder, sby_file, task, options, workdir = run
            if kind == "nofault":
                print(f"fault  {label:32s} missing  (no fault.txt)")
                failures += 1
            elif kind == "badfault":
                print(f"fault  {label:32s} missing  ({folder})")
                failures += 1
            elif kind == "proof":
                word, detail = describe(status, options, workdir)
                print(f"proof  {label:32s} {word:9s} ({detail}, {seconds:.0f} s)")
                if word not in ("proved", "reached"):
                    failures += 1
            else:
                word = {"FAIL": "found", "PASS": "missed"}.get(status, "undecided")
                broken = ", ".join(failed_properties(workdir)) or f"sby status {status}"
                print(f"fault  {label:32s} {word:9s} ({broken}, {seconds:.0f} s)")
                if word != "found":
                    failures += 1

    print("formal: " + ("all proofs proved and all faults found" if failures == 0
                        else f"{failures} result(s) other than proved, reached or found"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
