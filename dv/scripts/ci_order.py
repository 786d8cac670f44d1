#!/usr/bin/env python3
"""Group the tests by testbench, order CI jobs longest first, or record the durations of the last run."""

import argparse
import os
import pathlib
import subprocess
import sys

SUFFIXES = (".rc", ".result", ".batch")
DEFAULT_SECONDS = 60  # a job with no recorded duration


def job_key(build, job):
    relative = os.path.relpath(job, build)
    for suffix in SUFFIXES:
        if relative.endswith(suffix):
            return relative[: -len(suffix)]
    return relative


def job_log(build, job):
    """The log written from the start to the end of a job."""
    key = job_key(build, job)
    if key.startswith("mutants/"):
        return None
    if key.endswith("/sim"):
        return pathlib.Path(build, key[: -len("/sim")] + ".build.log")
    return pathlib.Path(build, key + ".log")


def measured_seconds(build, job):
    if not pathlib.Path(job).exists():
        return None
    time_file = pathlib.Path(build, job_key(build, job) + ".time")
    if time_file.exists():
        return int(time_file.read_text().split()[0])
    log = job_log(build, job)
    if log is None or not log.exists():
        return None
    born, modified = subprocess.run(["stat", "-c", "%W %Y", str(log)], capture_output=True, text=True,
                                    check=True).stdout.split()
    if int(born) == 0:
        return None
    return int(modified) - int(born)


def read_durations(path):
    recorded = {}
    for line in pathlib.Path(path).read_text().splitlines():
        if line.strip():
            seconds, key = line.split()
            recorded[key] = int(seconds)
    return recorded


def test_groups(recorded, tests, group_seconds):
    """Tests of one testbench, longest first, packed into groups of at most group_seconds.

    tests holds NAME@BENCH words. A group is named after its first test.
    """
    benches = {}
    for word in tests:
        name, bench = word.split("@", 1)
        benches.setdefault(bench, []).append(name)
    groups = {}
    for names in benches.values():
        names = sorted(names, key=lambda name: -recorded.get("test/" + name, DEFAULT_SECONDS))
        current, total = [], 0
        for name in names:
            seconds = recorded.get("test/" + name, DEFAULT_SECONDS)
            if current and total + seconds > group_seconds:
                groups[current[0]] = current
                current, total = [], 0
            current.append(name)
            total += seconds
        if current:
            groups[current[0]] = current
    return groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["order", "groups", "record"])
    parser.add_argument("build")
    parser.add_argument("--durations", help="recorded durations, seconds and job on each line")
    parser.add_argument("--group-seconds", type=int, default=240)
    parser.add_argument("--tests", nargs="*", default=[], help="NAME@BENCH of every test")
    parser.add_argument("jobs", nargs="*")
    args = parser.parse_intermixed_args()

    # Measured durations replace the recorded ones, and a job that did not run keeps its recorded one
    if args.mode == "record":
        durations = read_durations(args.durations) if args.durations else {}
        for job in args.jobs:
            seconds = measured_seconds(args.build, job)
            if seconds is not None:
                durations[job_key(args.build, job)] = seconds
            elif job_key(args.build, job) not in durations:
                print(f"no duration for {job}", file=sys.stderr)
        for key, seconds in sorted(durations.items(), key=lambda item: (-item[1], item[0])):
            print(f"{seconds} {key}")
        return

    recorded = read_durations(args.durations)
    groups = test_groups(recorded, args.tests, args.group_seconds)
    if args.mode == "groups":
        print(" ".join(f"{first}={','.join(names)}" for first, names in groups.items()))
        return

    def seconds(job):
        key = job_key(args.build, job)
        if key.startswith("test/") and job.endswith(".batch"):
            names = groups.get(key[len("test/"):], [])
            return sum(recorded.get("test/" + name, DEFAULT_SECONDS) for name in names)
        return recorded.get(key, DEFAULT_SECONDS)

    print(" ".join(sorted(args.jobs, key=lambda job: -seconds(job))))


if __name__ == "__main__":
    main()
