#!/usr/bin/env python3
# ==========================================================================
# run_formal.py : runs every SymbiYosys task and prints one verdict each
# ==========================================================================

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent


# --------------------------------------------------------------------------
# Task options from the sby file
# --------------------------------------------------------------------------

def sections(text):
    result = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^\[(\w+)\]\s*$", line)
        if header:
            name = header.group(1)
            result[name] = []
        elif name is not None and line.strip():
            result[name].append(line.strip())
    return result


def for_task(lines, task):
    picked = []
    for line in lines:
        tagged = re.match(r"^([\w ]+):\s*(.*)$", line)
        if tagged and not tagged.group(1).startswith(("mode", "depth")):
            if task in tagged.group(1).split():
                picked.append(tagged.group(2))
        else:
            picked.append(line)
    return picked


def task_options(path):
    text = path.read_text()
    parts = sections(text)
    tasks = parts.get("tasks", ["prove"])
    held = re.search(r"^# held out: (.*)$", text, re.M)
    result = []
    for task in tasks:
        options = dict(line.split(None, 1) for line in for_task(parts["options"], task))
        engines = for_task(parts["engines"], task)
        result.append({
            "proof": path.stem,
            "task": task,
            "mode": options.get("mode", "bmc"),
            "depth": options.get("depth", "20"),
            "engine": engines[0] if engines else "none",
            "held": held.group(1) if held else None,
        })
    return result


# --------------------------------------------------------------------------
# One task
# --------------------------------------------------------------------------

def run(item, build, limit, run_held):
    workdir = build / f"{item['proof']}_{item['task']}"
    name = f"formal_{item['proof']}_{item['task']}"
    if item["held"] and not run_held:
        return f"FAIL {name}: not run, held out ({item['held']})", False
    command = ["sby", "-f", "-d", str(workdir), f"{item['proof']}.sby", item["task"]]
    start = time.time()
    try:
        done = subprocess.run(command, cwd=HERE, capture_output=True, text=True, timeout=limit)
        output = done.stdout + done.stderr
        status = re.findall(r"DONE \((\w+), rc=\d+\)", output)
        verdict = status[-1] if status else "ERROR"
    except subprocess.TimeoutExpired:
        output = ""
        verdict = "TIMEOUT"
    seconds = time.time() - start
    (build / f"{item['proof']}_{item['task']}.log").write_text(output)

    if item["mode"] == "prove":
        reach = "unbounded"
    elif item["mode"] == "cover":
        reached = len(set(re.findall(r"Reached cover statement .* at \S+: (\S+)", output)))
        reach = f"depth {item['depth']}, {reached} covers reached"
    else:
        reach = f"depth {item['depth']}"
    detail = f"{item['mode']}, {item['engine']}, {reach}, {seconds:.0f} s"
    if verdict == "PASS":
        return f"PASS {name} ({detail})", True
    failed = re.findall(r"(?:failed assertion|unreached cover statement) \S+\.(\S+) at", output)
    reason = verdict.lower() if not failed else f"{verdict.lower()} {', '.join(sorted(set(failed)))}"
    return f"FAIL {name}: {reason} ({detail}, log in {build.name}/{workdir.name})", False


# --------------------------------------------------------------------------
# All tasks
# --------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=900, help="seconds per task")
    parser.add_argument("--run-held", action="store_true", help="also run held-out proofs")
    parser.add_argument("proofs", nargs="*")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    files = sorted(HERE.glob("*.sby"))
    if args.proofs:
        files = [path for path in files if path.stem in args.proofs]
    items = [item for path in files for item in task_options(path)]
    if not items:
        print("FAIL formal: no proof found")
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda item: run(item, build, args.limit, args.run_held), items))

    failures = 0
    for line, passed in results:
        print(line)
        failures += 0 if passed else 1
    print(f"formal: {len(results)} tasks, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
