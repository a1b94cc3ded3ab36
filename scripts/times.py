#!/usr/bin/env python3
"""Print the wall and CPU time of each CI stage and of the largest jobs"""

import argparse
import collections
import os
import sys

# Stage of a job, from the start of its make target
STAGES = [("sim.", "models"), ("test.", "test"), ("stage.test", "test"), ("lint.", "lint"),
          ("format-check", "lint"), ("stage.lint", "lint"), ("elab.", "elab"),
          ("stage.elab", "elab"), ("formal.", "formal"), ("stage.formal", "formal"),
          ("stage.coverage", "coverage"), ("mutant", "mutants"), ("stage.mutants", "mutants"),
          ("vectors", "vectors")]
ORDER = ["vectors", "lint", "elab", "formal", "models", "test", "coverage", "mutants", "other"]


def stage_of(job):
    return next((stage for prefix, stage in STAGES if job.startswith(prefix)), "other")


def read_jobs(folder):
    jobs = {}
    for name in sorted(os.listdir(folder)):
        fields = open(os.path.join(folder, name)).read().split()
        if len(fields) != 5:
            print(f"times: {name} has an unreadable record, left out")
            continue
        start, end, user, system = (float(field) for field in fields[:4])
        jobs[name] = (start, end, user + system, int(fields[4]))
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--largest", type=int, default=20)
    arguments = parser.parse_args()
    folder = os.path.join(os.environ.get("BUILD", "build"), "times")
    origin = float(os.environ.get("START_TIME", "0"))
    if not os.path.isdir(folder) or not os.listdir(folder):
        print(f"times: no job was timed in {folder}")
        sys.exit(1)
    jobs = read_jobs(folder)
    origin = origin or min(start for start, _, _, _ in jobs.values())

    # Group the jobs by stage, each stage from its first start to its last end
    stages = collections.defaultdict(list)
    for name, record in jobs.items():
        stages[stage_of(name)].append(record)
    print("times: stage, jobs, seconds after the start, wall seconds and CPU minutes")
    print(f"  {'stage':10} {'jobs':>5} {'start':>7} {'end':>7} {'wall':>7} {'CPU min':>8}")
    total = 0.0
    for stage in [stage for stage in ORDER if stage in stages]:
        records = stages[stage]
        first = min(start for start, _, _, _ in records) - origin
        last = max(end for _, end, _, _ in records) - origin
        cpu = sum(record[2] for record in records) / 60
        total += cpu
        print(f"  {stage:10} {len(records):5} {first:7.0f} {last:7.0f} {last - first:7.0f} "
              f"{cpu:8.1f}")
    end = max(end for _, end, _, _ in jobs.values()) - origin
    print(f"  {'all':10} {len(jobs):5} {0:7.0f} {end:7.0f} {end:7.0f} {total:8.1f}")

    # List the jobs that take the most CPU time
    print(f"times: the {arguments.largest} largest jobs by CPU time")
    print(f"  {'CPU min':>8} {'wall':>7} {'end':>7}  job")
    largest = sorted(jobs.items(), key=lambda item: -item[1][2])[:arguments.largest]
    for name, (start, finish, cpu, status) in largest:
        print(f"  {cpu / 60:8.1f} {finish - start:7.0f} {finish - origin:7.0f}  {name}")


if __name__ == "__main__":
    main()
