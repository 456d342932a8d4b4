#!/usr/bin/env python3
"""Coverage of the RTL from the Verilator coverage files of the tests.

  coverage.py bind FILELIST
      prints the cover point bind file when FILELIST holds the block's top
  coverage.py tests NAME=FILELIST...
      prints the names of the tests whose file list holds RTL
  coverage.py universes --builds BUILDLIST... --lists NAME=FILELIST...
      prints BUILDLIST=NAME for each build, NAME being the first test whose file list
      names the build's list, or nothing after = when no test does
  coverage.py report --dir DIR --universes BUILDLIST=FILE... --lists NAME=FILELIST... [options]
      sums the points of the RTL under rtl/ over every instance and parameter
      set, from every listed test whose file list holds RTL and that --left-out
      does not name, has verilator_coverage report them per unit, and checks
      them against the threshold
  coverage.py compare BASE NEW [--files GLOB...] [--instances [--blocks MODULE...]]
      compares two coverage files point by point, for the points of the files
      that a GLOB matches (every file without one), and fails on a point whose
      count differs or that only one file holds

Lines and branches of builds whose file lists define other package constants
(the user count) are compiled apart and counted apart: each test counts against
the universe of the builds with its own constants, and their units are reported
with the user count appended, such as bpu_u16. Cover points are counted for each
build, against the build whose list the test's file list names.
"""

import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys
import textwrap

BIND_FILE = "dv/coverage/lup_cover_bind.sv"
TOP_FILE = "rtl/lup_top.sv"
HEADER = "# SystemC::Coverage-3"
POINT_RE = re.compile(r"C '(.*)' (\d+)")
SUMMARY_RE = re.compile(r"( +)(line|toggle|branch|expr|fsm_state|fsm_arc)\s*:\s*[\d.]+%"
                        r" \(\s*(\d+)/\s*(\d+)\)")
SECTIONS = ("Coverage Summary:", "Hierarchy Coverage Summary:", "Design Unit Coverage Summary:")

# units of rtl/units/lup_<name>[_<part>].sv
UNITS = ["bpu", "bias_engine", "eq", "fft", "ipu", "job_engine", "lane_feeder", "llr", "pic",
         "rd_dma", "wr_dma"]
UNIT_ALIASES = {"bias_engine": "bpu"}

# package constant that sets a build apart, with the value that lup_pkg takes
# when a file list defines none
CONSTANT = "LUP_USERS"
CONSTANT_DEFAULT = "8"
CONSTANT_TAG = "_u"
DEFINE_RE = re.compile(r"\+define\+(\w+)=(\S+)")


class CoverageError(Exception):
    pass


def unit_of(path):
    if path.startswith("rtl/common/"):
        return "common"
    stem = pathlib.PurePath(path).stem.removeprefix("lup_")
    if path.startswith("rtl/units/"):
        for name in UNITS:
            if stem == name or stem.startswith(name + "_"):
                return UNIT_ALIASES.get(name, name)
    elif path.startswith("rtl/") and path.count("/") == 1:
        return "top"
    raise CoverageError(f"{path}: no unit is known for this file")


def read_points(path):
    """Fields and count of every point of a Verilator coverage file."""
    with open(path, encoding="utf-8") as stream:
        if stream.readline().rstrip("\n") != HEADER:
            raise CoverageError(f"{path}: not a Verilator coverage file")
        for number, text in enumerate(stream, 2):
            match = POINT_RE.fullmatch(text.rstrip("\n"))
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            yield fields, int(match.group(2))


def write_points(path, points):
    with open(path, "w", encoding="utf-8") as stream:
        stream.write(HEADER + "\n")
        for key, count in points.items():
            stream.write(f"C '{key}' {count}\n")


def rtl_key(fields, constant=CONSTANT_DEFAULT):
    """The point with its unit and file as hierarchy, so that every instance adds to it.
    Points of builds with other constants get units of their own."""
    path = fields["f"]
    unit = unit_of(path)
    if constant != CONSTANT_DEFAULT:
        unit += CONSTANT_TAG + constant
    kept = [(k, v) for k, v in fields.items() if k not in ("h", "page")]
    kept.append(("h", f"{unit}.{pathlib.PurePath(path).stem}"))
    return "".join(f"\x01{k}\x02{v}" for k, v in kept)


Exclusion = collections.namedtuple("Exclusion", "pattern line kind reason where point")
EXCLUSION_RE = re.compile(
    r'(\S+)\s+(line|branch|all|cover)\s+(?:"([^"]*)"\s+)?(\S+\s+\S+\s+\S+.*)')


def read_exclusions(path):
    """Entries of PATH KIND ["TEXT"] REASON. TEXT names one line of PATH, and the points
    whose span holds that line are excluded. A cover entry names a build's file list as
    PATH and a cover point as TEXT."""
    exclusions = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = EXCLUSION_RE.fullmatch(text)
        if not match:
            raise CoverageError(f"{where}: needs a path, line, branch, all or cover, and a reason")
        pattern, kind, anchor, reason = match.groups()
        if kind == "cover":
            if anchor is None:
                raise CoverageError(f"{where}: a cover entry needs the point's name in quotes")
            exclusions.append(Exclusion(pattern, None, kind, reason, where, anchor))
            continue
        line = None
        if anchor is not None:
            source = pathlib.Path(pattern).read_text().splitlines()
            lines = [n for n, content in enumerate(source, 1) if anchor in content]
            if len(lines) != 1:
                raise CoverageError(f"{where}: {pattern} holds '{anchor}' on {len(lines)} lines,"
                                    " not on exactly one")
            line = lines[0]
        exclusions.append(Exclusion(pattern, line, kind, reason, where, None))
    return exclusions


def point_lines(fields):
    """The source lines of a point, from its span such as 103-104,115."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def excluded(exclusions, fields):
    for exclusion in exclusions:
        if (exclusion.kind != "cover" and exclusion.kind in (fields["t"], "all")
                and fnmatch.fnmatchcase(fields["f"], exclusion.pattern)
                and (exclusion.line is None or exclusion.line in point_lines(fields))):
            return exclusion
    return None


def cover_excluded(exclusions, build, name):
    for exclusion in exclusions:
        if (exclusion.kind == "cover" and exclusion.point == name
                and fnmatch.fnmatchcase(build, exclusion.pattern)):
            return exclusion
    return None


def report(args):
    out = []
    directory = pathlib.Path(args.dir)

    # the universes name every point of every build, and their counts are not used
    exclusions = read_exclusions(args.exclusions)
    used = collections.Counter()
    rtl = {}
    covers = {}
    cover_exclusions = {}
    builds = []
    for buildlist, _, universe in (item.partition("=") for item in args.universes):
        constant = constant_of(buildlist)
        build = build_name(buildlist)
        builds.append(buildlist)
        rtl_points = 0
        for fields, _ in read_points(universe):
            if fields["t"] == "user" and fields["f"] == BIND_FILE:
                exclusion = cover_excluded(exclusions, buildlist, fields["o"])
                if exclusion:
                    used[exclusion.where] += 1
                    cover_exclusions[(build, fields["o"])] = exclusion
                else:
                    covers[(build, fields["o"])] = 0
            elif fields["t"] in ("line", "branch") and fields["f"].startswith("rtl/"):
                exclusion = excluded(exclusions, fields)
                if exclusion:
                    used[exclusion.where] += 1
                else:
                    rtl[rtl_key(fields, constant)] = 0
                    rtl_points += 1
        if not rtl_points:
            raise CoverageError(f"{universe}: holds no point of the RTL")
    if not covers:
        raise CoverageError("the universes hold no cover point")
    problems = [f"{e.where}: exclusion matches no point" for e in exclusions if not used[e.where]]

    # every test whose file list holds RTL counts unless it is left out, and a failed test
    # stops early, so its points are left out and the report fails
    tests = []
    no_rtl = []
    left_out = []
    names = set(args.known_issues)
    for name, _, filelist in (item.partition("=") for item in args.lists):
        names.add(name)
        if not holds_rtl(filelist):
            no_rtl.append(name)
        elif name in args.left_out:
            left_out.append(name)
        else:
            tests.append((name, filelist))
    problems.extend(f"{name} is left out, but it is not in the test list"
                    for name in sorted(set(args.left_out) - names))
    if not tests:
        raise CoverageError("no test of the list holds RTL")
    outside = 0
    excluded_hits = collections.defaultdict(list)
    for test, filelist in tests:
        result = directory / "run" / f"{test}.result"
        status = result.read_text().strip() if result.is_file() else "no result"
        if status != "PASS":
            problems.append(f"test {test} did not pass ({status}), see {directory}/run/{test}.log")
            continue
        constant = constant_of(filelist)
        build = None
        for fields, count in read_points(directory / "run" / f"{test}.dat"):
            if fields["t"] == "user" and fields["f"] == BIND_FILE:
                build = build or build_of(test, filelist, builds)
                key = (build, fields["o"])
                if key in cover_exclusions:
                    if count:
                        excluded_hits[key].append(test)
                    continue
                if key not in covers:
                    raise CoverageError(f"{test}: cover point {fields['o']} is not in the"
                                        f" universe of build {build}")
                covers[key] += count
            elif fields["f"].startswith("rtl/") and fields["t"] in ("line", "branch"):
                key = rtl_key(fields, constant)
                if key in rtl:
                    rtl[key] += count
                elif not excluded(exclusions, fields):
                    outside += 1

    # figures of verilator_coverage, per unit and in total
    write_points(directory / "rtl.dat", rtl)
    figures = subprocess.run(
        [args.verilator_coverage, "--report", "summary,hier", str(directory / "rtl.dat")],
        check=True, capture_output=True, text=True).stdout
    (directory / "summary.txt").write_text(figures)
    table = parse_summary(figures)
    units = sorted(name for name in table if "." not in name and name != "total")

    # the figures must agree with the points written, unit by unit
    for kind in ("line", "branch"):
        for unit in units + ["total"]:
            points = [count for key, count in rtl.items()
                      if f"\x01t\x02{kind}\x01" in key
                      and (unit == "total" or f"\x01h\x02{unit}." in key)]
            counted = (sum(1 for count in points if count), len(points))
            if table[unit].get(kind, (0, 0)) != counted:
                raise CoverageError(f"verilator_coverage gives {unit} {kind}"
                                    f" {table[unit].get(kind)}, the points give {counted}")
    expected_units = sorted({key.split("\x01h\x02", 1)[1].split(".", 1)[0] for key in rtl})
    if units != expected_units:
        raise CoverageError(f"verilator_coverage reports units {units}, the points {expected_units}")

    out.append(f"{'unit':<14}{'lines':>22}{'branches':>22}")
    below = []
    for unit in units + ["total"]:
        row = f"{unit:<14}"
        for kind in ("line", "branch"):
            hit, total = table[unit].get(kind, (0, 0))
            share = f"{100.0 * hit / total:6.1f}%" if total else "     -"
            row += f"{hit:>8} / {total:<6}{share}"
            if unit != "total" and total and 100 * hit < args.threshold * total:
                below.append(f"{unit} {kind}")
        out.append(row)

    names = [build_name(buildlist) for buildlist in builds]
    missed = [f"{build} {name}" for build, name in sorted(covers, key=lambda key: (
        names.index(key[0]), key[1])) if not covers[(build, name)]]
    out.append(f"\ncover points: {sum(1 for count in covers.values() if count)} of {len(covers)}"
               f" hit, {len(cover_exclusions)} excluded")
    for build in names:
        counts = [count for key, count in covers.items() if key[0] == build]
        left = sum(1 for key in cover_exclusions if key[0] == build)
        out.append(f"  {build:<6}{sum(1 for count in counts if count):>5} of {len(counts):<5}"
                   f"{left:>3} excluded")
    out.extend(f"  not hit: {name}" for name in missed)
    out.append(f"\ntests run: {len(tests)}")
    out.extend(wrapped(test for test, _ in tests))
    out.append(f"tests left out of this run: {len(left_out)}")
    out.extend(wrapped(left_out))
    out.extend(f"not counted, known issue: {test}" for test in args.known_issues)
    out.extend(f"not run, its file list holds no RTL: {test}" for test in no_rtl)
    if outside:
        out.append(f"points of rtl/ outside every build, left out: {outside}")

    status = 0
    for kind in ("line", "branch"):
        hit_count, total = table["total"][kind]
        if 100 * hit_count < args.threshold * total:
            out.append(f"FAILED {kind} coverage {100.0 * hit_count / total:.1f}%"
                       f" is below {args.threshold:g}%")
            status = 1
    if below:
        out.append(f"below {args.threshold:g}%: " + ", ".join(below))
    if args.require_cover and missed:
        out.append(f"FAILED {len(missed)} cover points not hit")
        status = 1
    for (build, name), hit_by in sorted(excluded_hits.items()):
        problems.append(f"cover point {name} is excluded from build {build}, but"
                        f" {', '.join(hit_by)} hit it")
    for problem in problems:
        out.append("FAILED " + problem)
        status = 1
    print("\n".join(out))

    # details: exclusions, missed points and annotated sources
    with open(directory / "report.txt", "w", encoding="utf-8") as stream:
        stream.write("\n".join(out) + "\n\nexclusions\n")
        for exclusion in exclusions:
            count = used[exclusion.where]
            stream.write(f"  {exclusion.where}: {count} point{'' if count == 1 else 's'},"
                         f" {exclusion.reason}\n")
        stream.write("\nmissed points\n")
        for key, count in sorted(rtl.items(), key=lambda item: missed_order(item[0])):
            if not count:
                fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
                stream.write(f"  {fields['f']}:{fields.get('S', fields['l'])} {fields['t']}"
                             f" {fields['o']}\n")
        stream.write("\ncover points\n")
        stream.write(f"  {'point':<38}" + "".join(f"{name:>10}" for name in names) + "\n")
        for name in sorted({name for _, name in list(covers) + list(cover_exclusions)}):
            cells = []
            for build in names:
                if (build, name) in covers:
                    cells.append(f"{covers[(build, name)]:>10}")
                elif (build, name) in cover_exclusions:
                    cells.append(f"{'excluded':>10}")
                else:
                    cells.append(f"{'-':>10}")
            stream.write(f"  {name:<38}" + "".join(cells) + "\n")
    subprocess.run([
        args.verilator_coverage, "--annotate", str(directory / "annotated"), "--annotate-points",
        str(directory / "rtl.dat")
    ], check=True, stdout=subprocess.DEVNULL)
    return status


def compare_key(fields, instances, blocks):
    """A point without its page, and without its hierarchy unless instances are compared.
    The model of a hierarchical block adds its module's name after the instance's
    name in every scope of the block, and that name is dropped."""
    kept = {k: v for k, v in fields.items() if k not in ("h", "page")}
    if instances:
        kept["h"] = ".".join(scope for scope in fields.get("h", "").split(".")
                             if scope not in blocks)
    return tuple(sorted(kept.items()))


def compare(args):
    counts = []
    for path in (args.base, args.new):
        points = collections.Counter()
        for fields, count in read_points(path):
            if not args.files or any(fnmatch.fnmatchcase(fields["f"], glob) for glob in args.files):
                points[compare_key(fields, args.instances, args.blocks)] += count
        counts.append(points)
    base, new = counts
    if not base:
        raise CoverageError(f"{args.base}: no point matches")
    differ = sorted(key for key in set(base) | set(new) if base.get(key) != new.get(key))
    for key in differ:
        fields = dict(key)
        where = f"{fields['f']}:{fields.get('S', fields['l'])} {fields['t']} {fields['o']}"
        if "h" in fields:
            where += f" {fields['h']}"
        print(f"{where}: {base.get(key, 'missing')} / {new.get(key, 'missing')}")
    hit = [{key for key, count in points.items() if count} for points in counts]
    print(f"{len(base)} / {len(new)} points, {len(differ)} differ,"
          f" {len(hit[0] ^ hit[1])} hit in one file only")
    return 1 if differ else 0


def wrapped(names):
    return textwrap.wrap(" ".join(names), width=96, initial_indent="  ", subsequent_indent="  ",
                         break_on_hyphens=False)


def parse_summary(figures):
    """Hit and total of every kind, for the total and every scope of the hierarchy. Every line
    must be understood, and the summary must give the total lines and branches."""
    table = collections.defaultdict(dict)
    section = None
    name = None
    for number, text in enumerate(figures.splitlines(), 1):
        match = SUMMARY_RE.fullmatch(text)
        if text in SECTIONS:
            section = text
            name = "total" if section == SECTIONS[0] else None
        elif match and name is not None and len(match.group(1)) == (2 if name == "total" else 4):
            if section != SECTIONS[2]:
                table[name][match.group(2)] = (int(match.group(3)), int(match.group(4)))
        elif section in SECTIONS[1:] and re.fullmatch(r"  \S*", text):
            name = text.strip()
        else:
            raise CoverageError(f"verilator_coverage report, line {number}: unparsed: {text!r}")
    for kind in ("line", "branch"):
        if kind not in table["total"]:
            raise CoverageError(f"the report of verilator_coverage gives no total {kind} figure")
    return table


def build_name(buildlist):
    return pathlib.PurePath(buildlist).stem.removeprefix("lup_")


def build_of(test, filelist, builds):
    """The build whose list the test's file list names. Its cover points count there."""
    named = [buildlist for buildlist in builds if buildlist in listed(filelist)]
    if len(named) != 1:
        raise CoverageError(f"{test}: {filelist} holds cover points and names"
                            f" {len(named)} build lists, not exactly one")
    return build_name(named[0])


def constant_of(filelist):
    """The constant that a file list defines, at any depth, or the package's default."""
    values = {match.group(2) for match in DEFINE_RE.finditer("\n".join(defines(filelist)))
              if match.group(1) == CONSTANT}
    if len(values) > 1:
        raise CoverageError(f"{filelist}: defines {CONSTANT} as {', '.join(sorted(values))}")
    return values.pop() if values else CONSTANT_DEFAULT


def defines(path, seen=()):
    if path in seen or not pathlib.Path(path).is_file():
        raise CoverageError(f"{path}: file list is missing or includes itself")
    for text in pathlib.Path(path).read_text().splitlines():
        text = re.sub(r"(//|#).*", "", text).strip()
        if text.startswith("-f "):
            yield from defines(text[3:].strip(), seen + (path, ))
        elif text.startswith("+define+"):
            yield text


def holds_rtl(filelist):
    """A test whose file list is missing counts, so that it runs and fails."""
    return not pathlib.Path(filelist).is_file() or any(
        path.startswith("rtl/") for path in listed(filelist))


def missed_order(key):
    fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
    return fields["f"], int(fields["l"]), int(fields.get("n", 0))


def listed(path, seen=()):
    """Every file and file list that a file list names, at any depth."""
    if path in seen or not pathlib.Path(path).is_file():
        raise CoverageError(f"{path}: file list is missing or includes itself")
    for text in pathlib.Path(path).read_text().splitlines():
        text = re.sub(r"(//|#).*", "", text).strip()
        if text.startswith("-f "):
            yield text[3:].strip()
            yield from listed(text[3:].strip(), seen + (path, ))
        elif text and not text.startswith(("+", "-")):
            yield text


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("bind").add_argument("filelist")
    commands.add_parser("tests").add_argument("lists", nargs="*", metavar="NAME=FILELIST")
    universes = commands.add_parser("universes")
    universes.add_argument("--builds", nargs="+", required=True, metavar="BUILDLIST")
    universes.add_argument("--lists", nargs="+", required=True, metavar="NAME=FILELIST")
    run = commands.add_parser("report")
    run.add_argument("--dir", required=True)
    run.add_argument("--universes", nargs="+", required=True, metavar="BUILDLIST=FILE")
    run.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    run.add_argument("--lists", nargs="+", required=True, metavar="NAME=FILELIST")
    run.add_argument("--known-issues", nargs="*", default=[])
    run.add_argument("--left-out", nargs="*", default=[], metavar="NAME",
                     help="tests of the list that this run leaves out")
    run.add_argument("--threshold", type=float, default=90.0)
    run.add_argument("--require-cover", action="store_true")
    run.add_argument("--verilator-coverage", default="verilator_coverage")
    pair = commands.add_parser("compare")
    pair.add_argument("base")
    pair.add_argument("new")
    pair.add_argument("--files", nargs="*", default=[], metavar="GLOB")
    pair.add_argument("--instances", action="store_true",
                      help="compare each instance, in files written per instance")
    pair.add_argument("--blocks", nargs="*", default=[], metavar="MODULE",
                      help="modules verilated as hierarchical blocks")
    args = parser.parse_args()
    try:
        if args.command == "bind":
            if TOP_FILE in listed(args.filelist):
                print(BIND_FILE)
            return 0
        if args.command == "universes":
            lists = [item.partition("=")[::2] for item in args.lists]
            for buildlist in args.builds:
                names = [name for name, filelist in lists
                         if pathlib.Path(filelist).is_file() and buildlist in listed(filelist)]
                print(f"{buildlist}={names[0] if names else ''}")
            return 0
        if args.command == "tests":
            for name, _, filelist in (item.partition("=") for item in args.lists):
                if holds_rtl(filelist):
                    print(name)
            return 0
        if args.command == "compare":
            return compare(args)
        return report(args)
    except (CoverageError, OSError, ValueError, KeyError, subprocess.CalledProcessError) as error:
        print(f"FAILED {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
