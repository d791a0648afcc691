#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pav_formal_run.py
# Runs every proof and writes the result table
# -----------------------------------------------------------------------------
"""Runs each task of each .sby file and prints one row per proof.

Exit status 1 unless every proof passed. A proof that fails, errors, times
out or stays undecided is a failure.
"""

import argparse
import os
import subprocess
import sys
import time


def sections(path):
    """Section name to list of lines, in the order of the file."""
    result = {}
    name = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("[") and line.endswith("]"):
                name = line[1:-1].strip()
                result[name] = []
            elif name is not None and line.strip() and not line.startswith("#"):
                result[name].append(line.strip())
    return result


def option(lines, key, task):
    """Value of an [options] key for a task, task-specific lines first."""
    value = None
    for line in lines:
        scope = None
        if ":" in line.split()[0]:
            scope, line = line.split(":", 1)
            line = line.strip()
        words = line.split(None, 1)
        if len(words) == 2 and words[0] == key and scope in (None, task):
            if scope == task or value is None:
                value = words[1]
    return value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder of the .sby files")
    parser.add_argument("build", help="work folder of the runs")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", nargs="*", default=None, help="names of .sby files to run")
    options = parser.parse_args()

    folder = os.path.abspath(options.folder)
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    files = sorted(name for name in os.listdir(folder) if name.endswith(".sby"))
    if options.only:
        files = [name for name in files if name[:-4] in options.only]
    if not files:
        print("FAIL formal: no proofs found in %s" % folder)
        return 1

    rows = []
    for name in files:
        config = sections(os.path.join(folder, name))
        tasks = config.get("tasks", []) or [None]
        for task in tasks:
            label = name[:-4] + ("_" + task if task else "")
            work = os.path.join(build, label)
            command = ["sby", "-f", "-d", work, name] + ([task] if task else [])
            mode = option(config.get("options", []), "mode", task) or "?"
            depth = option(config.get("options", []), "depth", task) or "20"
            start = time.time()
            try:
                with open(work + ".log", "w", encoding="utf-8") as log:
                    subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=options.timeout, check=False)
                status_file = os.path.join(work, "status")
                status = "ERROR"
                if os.path.exists(status_file):
                    with open(status_file, encoding="utf-8") as handle:
                        words = handle.read().split()
                    status = words[0] if words else "ERROR"
            except subprocess.TimeoutExpired:
                status = "TIMEOUT"
            seconds = time.time() - start
            engines = " ".join(config.get("engines", []))
            method = "PDR" if "pdr" in engines.split() else "k-induction"
            kind = "unbounded (%s)" % method if mode == "prove" else "bounded"
            rows.append((label, mode, depth, kind, status, seconds))
            print("%-22s %-6s depth %-4s %-24s %-8s %6.0f s" % rows[-1], flush=True)

    print()
    failed = [row[0] for row in rows if row[4] != "PASS"]
    if failed:
        print("FAIL formal: %s" % " ".join(failed))
        return 1
    print("PASS formal (%d proofs)" % len(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
