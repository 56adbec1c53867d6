#!/usr/bin/env python3
import argparse
import os
import re
import sys


def fail(message):
    print(f"FAILED      coverage ({message})")
    sys.exit(1)


# SOURCES
def read_file_list(path, seen=None):
    seen = set() if seen is None else seen
    if not os.path.isfile(path):
        fail(f"{path} is missing")
    files = []
    for word in open(path).read().split():
        if word.startswith("+"):
            continue
        if word == "-f":
            continue
        if word.endswith(".f"):
            if word not in seen:
                seen.add(word)
                files += read_file_list(word, seen)
            continue
        files.append(os.path.normpath(word))
    return files


# COVERAGE DATA
def read_points(path):
    if not os.path.isfile(path):
        fail(f"{path} is missing")
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(open(path, encoding="latin-1"), 1):
        text = text.rstrip("\n")
        if not text or text.startswith("#"):
            continue
        match = pattern.match(text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            key, _, value = part.partition("\x02")
            fields[key] = value
        for key in ("f", "l", "t", "page"):
            if key not in fields:
                fail(f"{path}:{number}: point without '{key}'")
        fields["count"] = int(match.group(2))
        points.append(fields)
    if not points:
        fail(f"{path} holds no points")
    return points


def read_info_lines(path):
    if not os.path.isfile(path):
        fail(f"{path} is missing")
    lines = {}
    source = None
    for text in open(path):
        text = text.strip()
        if text.startswith("SF:"):
            source = os.path.normpath(text[3:])
        elif text.startswith("DA:"):
            if source is None:
                fail(f"{path}: DA record outside a source")
            number, count = text[3:].split(",")[:2]
            key = (source, int(number))
            lines[key] = max(lines.get(key, 0), int(count))
    if not lines:
        fail(f"{path} holds no line records")
    return lines


def span_lines(point):
    span = point.get("S", point["l"])
    lines = set()
    for piece in span.split(","):
        if "-" in piece:
            first, last = piece.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif piece:
            lines.add(int(piece))
    return lines


# EXCLUSIONS
def read_exclusions(path, sources):
    if not os.path.isfile(path):
        fail(f"{path} is missing")
    excluded = {}
    pattern = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$")
    for number, text in enumerate(open(path), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        match = pattern.match(text)
        if not match:
            fail(f"{path}:{number}: expected FILE:LINE[-LINE] and a reason")
        source = os.path.normpath(match.group(1))
        if source not in sources:
            fail(f"{path}:{number}: {source} is not an RTL source")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        for line in range(first, last + 1):
            excluded[(source, line)] = (number, match.group(4))
    return excluded


def unit_of(source):
    folder = os.path.dirname(source)
    return "rtl" if folder == "rtl" else folder[len("rtl/"):]


def percent(hit, total):
    return 100.0 * hit / total


# Only the known-issues row of cover points not hit lists a cover, so that a name
# mentioned in another row does not pass.
def not_hit_row(text):
    row = []
    inside = False
    for line in text.splitlines():
        start = re.match(r"(\s*)\* - ", line)
        if start and not inside and line[start.end():].strip() == "Cover points not hit":
            inside = True
            indent = start.group(1)
            continue
        if inside and start and start.group(1) == indent:
            break
        if inside:
            row.append(line)
    return "\n".join(row)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--sources", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    sources = set(read_file_list(options.sources))
    points = read_points(options.data)
    info_lines = read_info_lines(options.info)
    excluded = read_exclusions(options.exclusions, sources)
    used_exclusions = set()

    # LINES
    lines = {}
    for (source, line), count in info_lines.items():
        if not source.startswith("rtl/"):
            continue
        if (source, line) in excluded:
            used_exclusions.add((source, line))
            continue
        lines[(source, line)] = count

    # BRANCHES
    # A branch point counts once over every instance of its module.
    branches = {}
    for point in points:
        source = os.path.normpath(point["f"])
        if point["t"] != "branch" or not source.startswith("rtl/"):
            continue
        if (source, int(point["l"])) in excluded:
            used_exclusions.add((source, int(point["l"])))
            continue
        key = (source, int(point["l"]), point.get("n", ""), point.get("o", ""))
        branches[key] = max(branches.get(key, 0), point["count"])

    for key, (number, _) in excluded.items():
        if key not in used_exclusions:
            fail(f"{options.exclusions}:{number}: no coverage point on {key[0]}:{key[1]}")

    # A file of continuous assignments and instances alone carries no point.
    procedural = re.compile(r"^\s*(always|initial)\b", re.M)
    with_points = {key[0] for key in info_lines}
    missing = sorted(source for source in sources
                     if source not in with_points and procedural.search(open(source).read()))
    if missing:
        fail("no coverage data for " + ", ".join(missing))
    pointless = sorted(source for source in sources if source not in with_points)

    # FIGURES
    report = []
    units = sorted({unit_of(source) for source in sources})
    rows = []
    for unit in ["all of rtl/"] + units:
        def mine(source):
            return unit == "all of rtl/" or unit_of(source) == unit
        line_total = sum(1 for key in lines if mine(key[0]))
        line_hit = sum(1 for key, count in lines.items() if mine(key[0]) and count > 0)
        branch_total = sum(1 for key in branches if mine(key[0]))
        branch_hit = sum(1 for key, count in branches.items() if mine(key[0]) and count > 0)
        if line_total == 0 or branch_total == 0:
            fail(f"no line or branch figure for {unit}")
        rows.append((unit, line_hit, line_total, branch_hit, branch_total))
    report.append(f"{'unit':<12} {'lines':>22} {'branches':>22}")
    for unit, line_hit, line_total, branch_hit, branch_total in rows:
        report.append(
            f"{unit:<12} {percent(line_hit, line_total):6.1f} % {line_hit:>6}/{line_total:<6}"
            f" {percent(branch_hit, branch_total):6.1f} % {branch_hit:>6}/{branch_total:<6}")
    report.append(f"exclusions: {len(excluded)} lines")
    report.append("no points (assignments and instances only): " + (", ".join(pointless) or "none"))

    # COVER POINTS
    covers = {}
    for point in points:
        if point["t"] != "user" or os.path.normpath(point["f"]) != options.covers:
            continue
        module = point["page"].split("/", 1)[-1]
        scope = re.split(r"\.u_lk_cov\w*\.", point.get("h", ""))[-1]
        name = f"{module}.{scope or point.get('o', '')}"
        covers[name] = max(covers.get(name, 0), point["count"])
    if not covers:
        fail(f"no cover point of {options.covers} in the data")
    if not os.path.isfile(options.known):
        fail(f"{options.known} is missing")
    known = not_hit_row(open(options.known).read())
    unlisted = []
    report.append("")
    report.append(f"cover points: {sum(1 for c in covers.values() if c)} of {len(covers)} hit")
    for name in sorted(covers):
        state = "hit" if covers[name] else "not hit"
        report.append(f"  {name:<50} {state:<8} {covers[name]}")
        if not covers[name] and name not in known:
            unlisted.append(name)

    text = "\n".join(report) + "\n"
    with open(options.out, "w") as handle:
        handle.write(text)
    print(text, end="")

    if unlisted:
        fail(f"cover points not hit and not in {options.known}: " + ", ".join(unlisted))
    whole = rows[0]
    if percent(whole[1], whole[2]) < options.min or percent(whole[3], whole[4]) < options.min:
        fail(f"rtl/ lines or branches under {options.min:g} %")
    print(f"coverage: rtl/ lines and branches at or above {options.min:g} %")


if __name__ == "__main__":
    main()
