#!/usr/bin/env python3
"""Line, branch and cover-point figures of the shipped RTL from a merged Verilator coverage file."""

import argparse
import os
import re
import sys
from collections import defaultdict

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                sys.exit(f"coverage: unparsed line {number} of {path}")
            keys = {}
            for field in match.group(1).split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    keys[name] = value
            points.append((keys, int(match.group(2))))
    return points


def span_lines(keys):
    span = keys.get("S", keys.get("l", "0"))
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4 or not all(fields):
                sys.exit(f"coverage: {path}:{number} needs file | line text | points | reason")
            rules.append({"where": f"{path}:{number}", "file": fields[0], "text": fields[1],
                          "kinds": set(fields[2].split(",")), "reason": fields[3], "used": 0})
    return rules


def excluded_lines(rule, sources):
    lines = sources.get(rule["file"])
    if lines is None:
        return set()
    return {number for number, text in enumerate(lines, 1) if rule["text"] in text}


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{hit:>7}/{total:<7} " + (f"{percent(hit, total):7.1f}" if total else f"{'-':>7}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--cover-prefix", default="dv/sva/mhn_cover_")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the points no run reached")
    args = parser.parse_args()

    with open(args.rtl_list, encoding="utf-8") as listing:
        rtl_files = [line.strip() for line in listing if line.strip().endswith(".v")]
    sources = {}
    for name in rtl_files:
        with open(name, encoding="utf-8") as source:
            sources[name] = source.read().split("\n")
    rules = read_exclusions(args.exclusions)
    cover_rules = {rule["text"]: rule for rule in rules if rule["kinds"] == {"cover"}}
    for rule in rules:
        if "cover" in rule["kinds"] and (rule["kinds"] != {"cover"} or
                                         not rule["file"].startswith(args.cover_prefix)):
            sys.exit(f"coverage: {rule['where']} excludes a cover point of a file other than "
                     f"{args.cover_prefix}*.sv or mixes it with other kinds")
    rule_lines = [(rule, excluded_lines(rule, sources)) for rule in rules if rule["kinds"] != {"cover"}]

    # one point per place in the source, hit when any instance hit it
    merged = {}
    user = {}
    for keys, count in read_points(args.data):
        name = keys.get("f", "")
        kind = keys.get("t", "")
        if kind == "user" and name.startswith(args.cover_prefix):
            label = keys.get("o", "?")
            user[label] = user.get(label, 0) + count
            continue
        if name not in sources or kind not in ("line", "branch"):
            continue
        place = (name, keys.get("l"), keys.get("n"), kind, keys.get("o"))
        if place not in merged:
            merged[place] = [keys, 0]
        merged[place][1] += count

    missed_points = []
    line_state = defaultdict(dict)  # file -> line -> hit
    branch = defaultdict(lambda: [0, 0])
    excluded = 0
    for (name, line, _, kind, comment), (keys, count) in merged.items():
        skip = False
        for rule, lines in rule_lines:
            if rule["file"] == name and int(line) in lines and \
                    ("all" in rule["kinds"] or comment in rule["kinds"]):
                rule["used"] += 1
                skip = True
        if skip:
            excluded += 1
            continue
        if count == 0:
            text = sources[name][int(line) - 1].strip() if 0 < int(line) <= len(sources[name]) else ""
            missed_points.append(f"{name}:{line} {comment} {text}")
        for number in span_lines(keys):
            line_state[name][number] = line_state[name].get(number, False) or count > 0
        if kind == "branch" and comment in BRANCH_KINDS:
            branch[name][1] += 1
            branch[name][0] += count > 0

    failed = False
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as listing:
            listing.write("".join(point + "\n" for point in sorted(missed_points)))
    print(f"{'module':28} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>7}")
    total = [0, 0, 0, 0]
    for name in rtl_files:
        states = line_state.get(name, {})
        line_hit = sum(states.values())
        line_all = len(states)
        branch_hit, branch_all = branch[name]
        total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit, total[3] + branch_all]
        module = os.path.splitext(os.path.basename(name))[0]
        print(f"{module:28} {figure(line_hit, line_all)} {figure(branch_hit, branch_all)}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'slice':28} {figure(total[0], total[1])} {figure(total[2], total[3])}")
    print(f"{excluded} points excluded by {len(rules)} rules in {args.exclusions}")

    for rule in rules:
        if rule["used"] == 0 and rule["kinds"] != {"cover"}:
            print(f"coverage: exclusion {rule['where']} matches no point")
            failed = True
    if total[1] == 0 or total[3] == 0:
        print(f"coverage: no line or branch points of the shipped RTL in {args.data}")
        failed = True
    if line_total < args.goal or branch_total < args.goal:
        print(f"coverage: slice under {args.goal:.0f}% (lines {line_total:.1f}%, branches {branch_total:.1f}%)")
        failed = True

    # cover points of the test plan
    if not user:
        print(f"coverage: no cover points from {args.cover_prefix}*.sv in {args.data}")
        failed = True
    # An excluded point is unreachable by its reason, so a hit proves the reason wrong.
    for label, rule in cover_rules.items():
        if label in user:
            rule["used"] += 1
    missed = sorted(label for label, count in user.items() if count == 0 and label not in cover_rules)
    for label in sorted(user):
        if label in cover_rules:
            state = "EXCL" if user[label] == 0 else "HIT!"
        else:
            state = "hit " if user[label] else "MISS"
        print(f"cover {state} {user[label]:>9} {label}")
    wrong = sorted(label for label in cover_rules if user.get(label, 0) != 0)
    excluded_points = sum(1 for label in cover_rules if label in user)
    print(f"cover points: {len(user) - len(missed) - excluded_points} hit, {len(missed)} missed, "
          f"{excluded_points} excluded")
    for label in wrong:
        print(f"coverage: excluded cover point {label} was hit, so its exclusion "
              f"({cover_rules[label]['where']}) does not hold")
    if missed or wrong:
        failed = True
    for rule in cover_rules.values():
        if rule["used"] == 0:
            print(f"coverage: exclusion {rule['where']} matches no cover point")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
