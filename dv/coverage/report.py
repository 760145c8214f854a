#!/usr/bin/env python3
# Coverage summary of the RTL

import argparse
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
TARGET = 90.0


class StageError(Exception):
    pass


def read_rows(path):
    """Return the non-comment lines of a list with their line numbers"""
    if not os.path.isfile(path):
        raise StageError(f"missing {path}")
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if text:
                rows.append((number, text))
    return rows


def test_list(bench):
    """Return the test names of a bench's CI list and whether each is expected to pass"""
    tests = []
    for _, text in read_rows(f"dv/{bench}/tests.txt"):
        words = text.split()
        if words[0] == "xfail":
            tests.append((words[1], False))
        else:
            tests.append((words[0], True))
    return tests


def results(build, bench):
    """Return the last outcome of every test of a bench, from its CI list and its measure list"""
    outcome = {}
    for tally in (f"{build}/{bench}.tally", f"{build}/{bench}.measure.tally"):
        if not os.path.isfile(tally):
            continue
        with open(tally) as handle:
            for text in handle:
                match = re.fullmatch(r"(passed|failed|xfailed|xpassed) ([\w.-]+)(/[\w.-]+| \(build\))?\n?", text)
                if not match:
                    raise StageError(f"{tally}: cannot parse '{text.strip()}'")
                if match.group(3) and match.group(3).startswith("/"):
                    outcome[match.group(3)[1:]] = match.group(1)
    return outcome


def covered_benches():
    return [text for _, text in read_rows(f"{HERE}/benches.txt")]


def missing_data(build):
    """Name the covered benches whose CI list has a test without its result or data"""
    missing = []
    for bench in covered_benches():
        outcome = results(build, bench)
        for name, expected in test_list(bench):
            data = f"{build}/{bench}/coverage/tests/{name}.dat"
            # A known failing test stops early and need not leave data
            if name not in outcome or (expected and not os.path.isfile(data)):
                missing.append(bench)
                break
    return missing


def merge(build, work):
    """Merge the data of every covered test and return the path of the info file"""
    files = []
    problems = []
    for bench in covered_benches():
        outcome = results(build, bench)
        for name, expected in test_list(bench):
            state = outcome.get(name, "not run")
            data = f"{build}/{bench}/coverage/tests/{name}.dat"
            if state not in ("passed", "xfailed", "xpassed") or (expected and state != "passed"):
                problems.append(f"{bench}/{name} {state}")
            elif expected and not os.path.isfile(data):
                problems.append(f"{bench}/{name} wrote no coverage data")
            elif state == "passed":
                files.append(data)
    if problems:
        raise StageError("tests of covered benches did not pass: " + ", ".join(problems))
    for path in files:
        for _ in data_points(path):
            pass
    print(f"[coverage] merging {len(files)} data files of {len(covered_benches())} testbenches")

    os.makedirs(work, exist_ok=True)
    info = f"{work}/coverage.info"
    merged = f"{work}/coverage.dat"
    for path in (info, merged):
        if os.path.exists(path):
            os.remove(path)
    for option, path in (("--write", merged), ("--write-info", info)):
        try:
            run = subprocess.run(["verilator_coverage", option, path] + files,
                                 capture_output=True, text=True)
        except OSError as error:
            raise StageError(f"cannot run verilator_coverage: {error}") from error
        if run.returncode != 0 or not os.path.isfile(path):
            raise StageError(f"verilator_coverage {option} failed: {run.stderr.strip()}")
    return merged, info


def parse_info(path):
    """Return {file: ({line: count}, {(line, index): count})} from an lcov info file"""
    records = {}
    current = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            tag, _, value = text.partition(":")
            if tag == "SF" and current is None:
                current = records.setdefault(value, ({}, {}))
                branch_count = 0
            elif tag == "DA" and current is not None and re.fullmatch(r"\d+,\d+", value):
                line, count = map(int, value.split(","))
                current[0][line] = max(current[0].get(line, 0), count)
            elif tag == "BRDA" and current is not None and re.fullmatch(r"\d+,\d+,\w+,(\d+|-)", value):
                line, _, _, count = value.split(",")
                current[1][(int(line), branch_count)] = 0 if count == "-" else int(count)
                branch_count += 1
            elif tag in ("BRF", "BRH") and current is not None and value.isdigit():
                pass
            elif text == "end_of_record" and current is not None:
                current = None
            elif tag == "TN" and current is None:
                pass
            else:
                raise StageError(f"{path}:{number}: cannot parse '{text}'")
    if current is not None:
        raise StageError(f"{path}: last record has no end")
    return records


def data_points(path):
    """Yield the key and count of every point of a Verilator coverage data file"""
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                raise StageError(f"{path}:{number}: cannot parse the line")
            yield match.group(1), int(match.group(2))


def parse_user_points(path):
    """Return (hit, total) of the SVA cover and covergroup points in a merged data file"""
    hit = total = 0
    for key, count in data_points(path):
        fields = dict(re.findall("\x01([^\x02]*)\x02([^\x01]*)", key))
        if fields.get("page", "").startswith("v_user"):
            total += 1
            hit += count > 0
    return hit, total


def apply_exclusions(records):
    """Drop the excluded lines and return the number of lines and branches dropped"""
    dropped_lines = dropped_branches = 0
    for number, text in read_rows(f"{HERE}/exclusions.txt"):
        words = text.split(None, 2)
        if len(words) < 3 or not re.fullmatch(r"\d+(-\d+)?", words[1]):
            raise StageError(f"exclusions.txt:{number}: needs a file, a line range and a reason")
        first, _, last = words[1].partition("-")
        first = int(first)
        last = int(last or first)
        lines, branches = records.get(words[0], ({}, {}))
        gone_lines = [line for line in lines if first <= line <= last]
        gone_branches = [key for key in branches if first <= key[0] <= last]
        if not gone_lines and not gone_branches:
            raise StageError(f"exclusions.txt:{number}: {words[0]} {words[1]} holds no coverage point")
        for line in gone_lines:
            del lines[line]
        for key in gone_branches:
            del branches[key]
        dropped_lines += len(gone_lines)
        dropped_branches += len(gone_branches)
    return dropped_lines, dropped_branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(records):
    """Print the line and branch figures of every RTL file, folder and the total"""
    rtl = {name: value for name, value in records.items() if name.startswith("rtl/")}
    folders = {}
    print(f"{'file':46} {'lines':>15} {'branches':>15}")
    for name in sorted(rtl):
        lines, branches = rtl[name]
        figures = (sum(count > 0 for count in lines.values()), len(lines),
                   sum(count > 0 for count in branches.values()), len(branches))
        folder = folders.setdefault(os.path.dirname(name), [0, 0, 0, 0])
        for index, value in enumerate(figures):
            folder[index] += value
        print(f"{name:46} {figures[0]:>6}/{figures[1]:<6} {percent(figures[0], figures[1]):5.1f}%"
              f" {figures[2]:>6}/{figures[3]:<6} {percent(figures[2], figures[3]):5.1f}%")
    print()
    total = [0, 0, 0, 0]
    for name in sorted(folders):
        figures = folders[name]
        for index, value in enumerate(figures):
            total[index] += value
        print(f"{name + '/':46} {figures[0]:>6}/{figures[1]:<6} {percent(figures[0], figures[1]):5.1f}%"
              f" {figures[2]:>6}/{figures[3]:<6} {percent(figures[2], figures[3]):5.1f}%")
    print()
    for kind, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        value = percent(hit, count)
        verdict = "MET" if value >= TARGET else "MISSED"
        print(f"[coverage] RTL {kind}: {hit}/{count} = {value:.1f}%, target {TARGET:.0f}% {verdict}")
    return rtl


def unelaborated(rtl):
    """Print the shipped RTL files that no covered bench elaborated into coverage points"""
    shipped = set()
    for path in glob.glob("rtl/*.f"):
        for _, text in read_rows(path):
            if text.startswith("rtl/") and text.endswith(".sv"):
                shipped.add(text)
    for name in sorted(shipped - set(rtl)):
        print(f"[coverage] {name} has no coverage points in the merged data")


def cover_points(build):
    """Check that a test of every cover point ran and passed; return the number missed"""
    outcomes = {}
    missed = 0
    rows = read_rows(f"{HERE}/cover_points.txt")
    print(f"[coverage] {len(rows)} cover points of the test plan")
    for number, text in rows:
        tests, separator, description = text.partition("|")
        if not separator or not tests.split():
            raise StageError(f"cover_points.txt:{number}: needs tests, '|' and a description")
        found = []
        for test in tests.replace(",", " ").split():
            bench, _, name = test.partition("/")
            if bench not in outcomes:
                outcomes[bench] = results(build, bench)
            if name == "*":
                names = [entry for entry, expected in test_list(bench) if expected]
                if names and all(outcomes[bench].get(entry) == "passed" for entry in names):
                    found.append(f"{bench}/* ({len(names)} tests)")
            elif outcomes[bench].get(name) == "passed":
                found.append(test)
        if found:
            print(f"[cover] hit     {description.strip()}: {', '.join(found)} passed")
        else:
            missed += 1
            print(f"[cover] MISSING {description.strip()}: none of {tests.strip()} ran and passed")
    return missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="build folder of make test")
    parser.add_argument("--missing", action="store_true",
                        help="only name the covered benches whose results or data are missing")
    options = parser.parse_args()
    try:
        if options.missing:
            print(" ".join(missing_data(options.build)))
            return 0
        merged, info = merge(options.build, f"{options.build}/coverage")
        records = parse_info(info)
        lines, branches = apply_exclusions(records)
        print(f"[coverage] {lines} lines and {branches} branches excluded")
        rtl = summarize(records)
        unelaborated(rtl)
        hit, total = parse_user_points(merged)
        print(f"[coverage] SVA cover and covergroup points: {hit}/{total} hit")
        missed = cover_points(options.build)
        print(f"[coverage] merged data in {merged}, lcov info in {info}")
        if missed:
            print(f"[coverage] FAIL: {missed} cover points without a passing test")
            return 1
        print("[coverage] PASS")
        return 0
    except StageError as error:
        print(f"[coverage] FAIL: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
