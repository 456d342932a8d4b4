#!/usr/bin/env python3
"""CPU time of every check, from the records that the runs leave in the build folder.

  cpu_times.py --build DIR --tests NAME... --ci-tests NAME... --coverage-tests NAME...
               --mutants TABLE --proofs LIST

Each record is the output of the shell's `times` after the run: its second line
holds the user and system time of the run's processes. A missing or unreadable
record fails the report, because a figure that was not measured is no zero.
"""

import argparse
import pathlib
import re
import sys

TIME_RE = re.compile(r"(\d+)m([\d.]+)s")


class RecordError(Exception):
    pass


def cpu_seconds(path):
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        raise RecordError(f"{path}: no record ({error.strerror})") from None
    if len(lines) < 2:
        raise RecordError(f"{path}: record has no line for child processes")
    fields = TIME_RE.findall(lines[1])
    if len(fields) != 2:
        raise RecordError(f"{path}: cannot read '{lines[1]}'")
    return sum(int(minutes) * 60 + float(seconds) for minutes, seconds in fields)


def table_ids(path):
    ids = []
    for line in pathlib.Path(path).read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or not fields[0] or fields[0] == "id":
            continue
        ids.append(fields[0])
    return ids


def proof_names(path):
    names = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            names.append(line.split()[0])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--ci-tests", nargs="+", required=True)
    parser.add_argument("--coverage-tests", nargs="+", required=True)
    parser.add_argument("--mutants", required=True)
    parser.add_argument("--proofs", required=True)
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    ci_tests = set(args.ci_tests)
    rows = []
    errors = []

    def add(step, item, path, in_ci):
        try:
            rows.append((step, item, cpu_seconds(path), in_ci))
        except RecordError as error:
            errors.append(str(error))

    for name in args.tests:
        add("simulator", name, build / "cpu" / "test" / f"{name}.cpu", name in ci_tests)

    coverage = build / "coverage"
    add("coverage build", "run-time library", coverage / "runtime" / "build.cpu", True)
    benches = sorted(path for path in (coverage / "obj").glob("*") if path.is_dir())
    if not benches:
        errors.append(f"{coverage / 'obj'}: no coverage builds")
    for bench in benches:
        list_name, _, top = bench.name.partition("@")
        add("coverage build", f"{list_name.replace('+', '/')} ({top})", bench / "build.cpu", True)
    for name in args.coverage_tests:
        add("coverage run", name, coverage / "run" / f"{name}.cpu", True)

    mutants = build / "mutants"
    for path in sorted((mutants / "baseline").glob("*.cpu")):
        add("mutant baseline", path.stem, path, True)
    for row in table_ids(args.mutants):
        add("mutant row", row, mutants / row / "cpu", True)

    for name in proof_names(args.proofs):
        add("proof", name, build / "formal" / f"{name}.cpu", True)

    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    print("   * - Step")
    print("     - Run")
    print("     - CPU seconds")
    print("     - In CI")
    for step in dict.fromkeys(row[0] for row in rows):
        for _, item, seconds, in_ci in sorted(
                (row for row in rows if row[0] == step), key=lambda row: -row[2]):
            print(f"   * - {step}")
            print(f"     - ``{item}``")
            print(f"     - {seconds:,.1f}")
            print(f"     - {'yes' if in_ci else 'no'}")

    print()
    print("Totals, CPU minutes (in CI / all):")
    for step in dict.fromkeys(row[0] for row in rows):
        selected = [row for row in rows if row[0] == step]
        in_ci = sum(row[2] for row in selected if row[3]) / 60
        total = sum(row[2] for row in selected) / 60
        print(f"  {step}: {in_ci:,.1f} / {total:,.1f}")
    print(f"  all steps: {sum(row[2] for row in rows if row[3]) / 60:,.1f} / "
          f"{sum(row[2] for row in rows) / 60:,.1f}")

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        print(f"{len(errors)} records missing or unreadable", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
