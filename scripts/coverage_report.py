#!/usr/bin/env python3
"""Line, branch and cover-point figures of each shipped build from Verilator coverage data."""
import argparse
import collections
import os
import re
import sys

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
CODE_TYPES = {"line", "branch"}


class DataError(Exception):
    pass


def parse_lines(text, where):
    lines = set()
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise DataError(f"{where}: line list '{text}' not understood")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_data(path, root):
    """Returns {key: [count, lines]} for code points and {name: count} for cover points."""
    code = {}
    cover = {}
    with open(path, errors="strict") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage-"):
            raise DataError(f"{path}: not a Verilator coverage file")
        for number, line in enumerate(handle, start=2):
            where = f"{path}:{number}"
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                raise DataError(f"{where}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise DataError(f"{where}: field '{item}' has no value")
                fields[key] = value
            count = int(match.group(2))
            kind = fields.get("t")
            if kind == "covergroup":
                name = fields.get("h")
                if not name:
                    raise DataError(f"{where}: cover point without a name")
                cover[name] = cover.get(name, 0) + count
                continue
            if kind not in CODE_TYPES:
                raise DataError(f"{where}: point type '{kind}' not expected")
            try:
                file_name = os.path.relpath(os.path.realpath(os.path.join(root, fields["f"])), root)
                key = (file_name, int(fields["l"]), int(fields["n"]), kind, fields["o"])
            except (KeyError, ValueError) as error:
                raise DataError(f"{where}: incomplete point ({error})") from None
            if fields["o"] != "block" and fields["o"] not in BRANCH_KINDS:
                raise DataError(f"{where}: point kind '{fields['o']}' not expected")
            lines = parse_lines(fields["S"], where) if "S" in fields else set()
            entry = code.setdefault(key, [0, lines])
            entry[0] += count
    return code, cover


def read_file_list(path, root):
    files = set()
    for line in open(path):
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            files.add(os.path.relpath(os.path.realpath(os.path.join(root, line)), root))
    return files


def read_exclusions(path, builds, root):
    entries = []
    for number, line in enumerate(open(path), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(\S+):(\d+)(?:-(\d+))?\s+(.*)", text)
        if not match:
            raise DataError(f"{path}:{number}: expected '<build> <file>:<first>[-<last>] <reason>'")
        build, file_name, first, last, reason = match.groups()
        if build != "all" and build not in builds:
            raise DataError(f"{path}:{number}: unknown build '{build}'")
        if len(reason.split()) < 3:
            raise DataError(f"{path}:{number}: an exclusion needs a reason")
        if not os.path.isfile(os.path.join(root, file_name)):
            raise DataError(f"{path}:{number}: {file_name} does not exist")
        entries.append(dict(build=build, file=file_name, first=int(first), last=int(last or first),
                            where=f"{path}:{number}", used=set()))
    return entries


def read_known_misses(path, builds):
    """Returns {(build, item): reason}, where item is a cover point name, 'lines' or 'branches'."""
    entries = {}
    if not os.path.exists(path):
        return entries
    for number, line in enumerate(open(path), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(\S+)\s+(.*)", text)
        if not match:
            raise DataError(f"{path}:{number}: expected '<build> <cover point|lines|branches> <reason>'")
        build, item, reason = match.groups()
        if build not in builds:
            raise DataError(f"{path}:{number}: unknown build '{build}'")
        if len(reason.split()) < 3:
            raise DataError(f"{path}:{number}: a known miss needs a reason")
        if (build, item) in entries:
            raise DataError(f"{path}:{number}: {build} {item} listed twice")
        entries[(build, item)] = reason
    return entries


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(build, universe, hits, cover, exclusions, sources, target, missed_path, known_misses):
    def excluded(file_name, line):
        for entry in exclusions:
            if entry["build"] in ("all", build) and entry["file"] == file_name and \
                    entry["first"] <= line <= entry["last"]:
                entry["used"].add(build)
                return True
        return False

    points = {key: entry for key, entry in universe.items() if key[0] in sources}
    line_hit = {}
    branch_total = branch_hit = 0
    branch_missed = []
    for key, (_, lines) in sorted(points.items()):
        file_name, line, _, _, kind = key
        hit = hits.get(key, 0) > 0
        if kind in BRANCH_KINDS and not excluded(file_name, line):
            branch_total += 1
            branch_hit += hit
            if not hit:
                branch_missed.append(f"{file_name}:{line} {kind}")
        for number in lines:
            if not excluded(file_name, number):
                place = (file_name, number)
                line_hit[place] = line_hit.get(place, False) or hit

    line_total = len(line_hit)
    lines_hit = sum(line_hit.values())
    per_file = collections.Counter(place[0] for place, hit in line_hit.items() if not hit)
    cover_total = len(cover)
    cover_missed = sorted(name for name, count in cover.items() if count == 0)

    with open(missed_path, "w") as handle:
        handle.write(f"# lines and branches of the {build} build not reached, and cover points never hit\n")
        for place, hit in sorted(line_hit.items()):
            if not hit:
                handle.write(f"line {place[0]}:{place[1]}\n")
        for text in branch_missed:
            handle.write(f"branch {text}\n")
        for name in cover_missed:
            handle.write(f"cover {name}\n")

    line_percent = percent(lines_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"coverage {build}: lines {lines_hit}/{line_total} ({line_percent:.1f}%), "
          f"branches {branch_hit}/{branch_total} ({branch_percent:.1f}%), "
          f"cover points {cover_total - len(cover_missed)}/{cover_total}")
    for file_name, count in per_file.most_common(8):
        print(f"    {count:5d} lines missed in {file_name}")
    failures = []
    if line_total == 0 or branch_total == 0:
        failures.append("no line or branch of the RTL in the data")
    if cover_total == 0:
        failures.append("no cover point in the data")

    # a listed miss is reported and does not fail, a listed item now met is reported
    missed = {"lines": line_percent < target, "branches": branch_percent < target}
    figures = {"lines": line_percent, "branches": branch_percent}
    for item in ("lines", "branches"):
        listed = (build, item) in known_misses
        if missed[item] and listed:
            print(f"    KNOWN-MISS {item} {figures[item]:.1f}% below the {target:.0f}% target: "
                  f"{known_misses[(build, item)]}")
        elif missed[item]:
            failures.append(f"{item} {figures[item]:.1f}% below the {target:.0f}% target")
        elif listed:
            print(f"    listed but hit: {item} {figures[item]:.1f}%, remove it from the known misses")
    unlisted = []
    for name in cover_missed:
        if (build, name) in known_misses:
            print(f"    KNOWN-MISS {name}: {known_misses[(build, name)]}")
        else:
            print(f"    cover point never hit: {name}")
            unlisted.append(name)
    if unlisted:
        failures.append(f"{len(unlisted)} cover points never hit and not listed as known misses")
    for listed_build, item in sorted(known_misses):
        if listed_build != build or item in ("lines", "branches"):
            continue
        if item not in cover:
            failures.append(f"known miss {item} is no cover point of the build")
        elif cover[item] > 0:
            print(f"    listed but hit: {item}, remove it from the known misses")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="folder with one folder per scope and test")
    parser.add_argument("--merged", required=True, help="folder with the merged data of each scope")
    parser.add_argument("--builds", nargs="+", required=True)
    parser.add_argument("--tests", default="", help="tests that must have left data")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known-misses", default="dv/coverage/known_misses.txt")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = os.getcwd()
    status = 0

    # every test must have left data newer than the RTL
    known = set()
    if os.path.exists(args.known):
        known = {line.split()[0] for line in open(args.known) if line.strip() and not line.startswith("#")}
    newest_rtl = max(os.path.getmtime(os.path.join("rtl", name)) for name in os.listdir("rtl"))
    found = {}
    for scope in sorted(os.listdir(args.data)) if os.path.isdir(args.data) else []:
        for test in os.listdir(os.path.join(args.data, scope)):
            folder = os.path.join(args.data, scope, test)
            files = [os.path.join(folder, name) for name in os.listdir(folder) if name.endswith(".dat")]
            if files and min(os.path.getmtime(name) for name in files) >= newest_rtl:
                found[test] = scope
    missing = [test for test in args.tests.split() if test not in found]
    listed = [test for test in missing if test in known]
    unlisted = [test for test in missing if test not in known]
    if listed:
        print(f"coverage: no data from the listed known failures {' '.join(listed)}")
    if unlisted:
        print(f"coverage: FAIL, no data newer than rtl/ from {len(unlisted)} tests, run make test first: "
              f"{' '.join(unlisted)}")
        status = 1

    try:
        exclusions = read_exclusions(args.exclusions, args.builds, root)
        known_misses = read_known_misses(args.known_misses, args.builds)
        unit_code, _ = read_data(os.path.join(args.merged, "unit.dat"), root) \
            if os.path.exists(os.path.join(args.merged, "unit.dat")) else ({}, {})
        for build in args.builds:
            path = os.path.join(args.merged, f"{build}.dat")
            if not os.path.exists(path):
                print(f"coverage {build}: FAIL, no data from any test of the {build} build")
                status = 1
                continue
            code, cover = read_data(path, root)
            hits = {key: entry[0] for key, entry in code.items()}
            for key, entry in unit_code.items():
                hits[key] = hits.get(key, 0) + entry[0]
            sources = read_file_list(f"rtl/ozk_dpd_{build}.f", root)
            failures = report(build, code, hits, cover, exclusions, sources, args.target,
                              os.path.join(args.merged, f"{build}_missed.txt"), known_misses)
            for text in failures:
                print(f"coverage {build}: FAIL, {text}")
            if failures:
                status = 1
        for entry in exclusions:
            builds = set(args.builds) if entry["build"] == "all" else {entry["build"]}
            if builds & {b for b in args.builds if os.path.exists(os.path.join(args.merged, f"{b}.dat"))} \
                    and not entry["used"]:
                print(f"coverage: FAIL, {entry['where']} excludes no point of the data")
                status = 1
    except (DataError, OSError, UnicodeDecodeError) as error:
        print(f"coverage: FAIL, {error}")
        status = 1

    print(f"coverage: {'passed' if status == 0 else 'failed'}, lists of what was missed in {args.merged}")
    return status


if __name__ == "__main__":
    sys.exit(main())
