import fnmatch
import re
import sys
from pathlib import Path


def fail(message):
    print(f"ERROR: {message}")
    sys.exit(2)


# EXCLUSIONS
# One per line: file glob | where | reason. The where field is a line range with a regex that
# must match one of its lines (so a range left behind by an edit fails), a /regex/ for single
# lines, or "function NAME" or "property NAME" for a declaration from its first line to its end.
# NAME may be * for every declaration of that kind.
def read_exclusions(path):
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split(" | ")]
        if len(fields) != 3 or not all(fields):
            fail(f"{path}:{number}: expected 'file | where | reason'")
        glob, where, reason = fields
        range_match = re.fullmatch(r"(\d+)(?:-(\d+))?\s+/(.+)/", where)
        if range_match:
            first = int(range_match.group(1))
            last = int(range_match.group(2) or first)
            rule = {"lines": (first, last), "anchor": re.compile(range_match.group(3))}
        elif len(where) > 2 and where.startswith("/") and where.endswith("/"):
            rule = {"regex": re.compile(where[1:-1])}
        elif re.fullmatch(r"(function|property) (\w+|\*)", where):
            rule = {"declaration": tuple(where.split())}
        else:
            fail(f"{path}:{number}: '{where}' is not 'N-M /regex/', /regex/, function NAME or property NAME")
        rule.update(glob=glob, where=where, reason=reason, lines_hit=0, branches_hit=0)
        rules.append(rule)
    return rules


def declaration_spans(body, kind, name):
    pattern = r"\w+" if name == "*" else re.escape(name)
    spans = []
    for first, text in enumerate(body, 1):
        if re.match(rf"\s*{kind}\b.*\b{pattern}\s*[(;]", text):
            for last in range(first, len(body) + 1):
                if re.match(rf"\s*end{kind}\b", body[last - 1]):
                    spans.append((first, last))
                    break
    return spans


SPANS = {}


def excluding_rule(rules, source, line, body):
    text = body[line - 1] if 0 < line <= len(body) else ""
    for rule in rules:
        if not fnmatch.fnmatch(source, rule["glob"]):
            continue
        if "lines" in rule and rule["lines"][0] <= line <= rule["lines"][1]:
            return rule
        if "regex" in rule and rule["regex"].search(text):
            return rule
        if "declaration" in rule:
            key = (source,) + rule["declaration"]
            if key not in SPANS:
                SPANS[key] = declaration_spans(body, *rule["declaration"])
            if any(first <= line <= last for first, last in SPANS[key]):
                return rule
    return None


# COVERAGE POINTS
# Points of one source location are summed over instances. A source line counts as hit
# when any point whose line set (S) holds it was hit.
def read_points(path):
    lines = {}
    branches = {}
    users = {}
    body = Path(path).read_text().splitlines()
    if not body or not body[0].startswith("# SystemC::Coverage"):
        fail(f"{path}: not a coverage file")
    for text in body[1:]:
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}: unparsed record '{text}'")
        fields = dict(item.split("\x02", 1) for item in match.group(1).strip("\x01").split("\x01"))
        count = int(match.group(2))
        source = fields["f"]
        kind = fields.get("t", "")
        if kind == "user":
            key = (source, int(fields["l"]), fields.get("o", ""))
            users[key] = users.get(key, 0) + count
            continue
        # Every bin of a bench covergroup counts as a cover point of its own
        if kind == "covergroup":
            key = (source, int(fields["l"]), fields.get("h", ""))
            users[key] = users.get(key, 0) + count
            continue
        if kind not in ("line", "branch"):
            fail(f"{path}: unexpected point type '{kind}' at {source}:{fields.get('l')}")
        if kind == "branch":
            key = (source, int(fields["l"]), fields["n"], fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count
        for span in filter(None, fields.get("S", "").split(",")):
            first, _, last = span.partition("-")
            for line in range(int(first), int(last or first) + 1):
                lines[(source, line)] = max(lines.get((source, line), 0), count)
    return lines, branches, users


def ranges(numbers):
    numbers = sorted(set(numbers))
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return [f"{a}" if a == b else f"{a}-{b}" for a, b in spans]


def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}%" if total else "   n/a "


def main():
    info_path, exclusions_path, rtl_glob, target, uncovered_path = sys.argv[1:6]
    target = float(target)
    rules = read_exclusions(exclusions_path)
    lines, branches, users = read_points(info_path)
    rtl_files = sorted(str(path) for path in Path().glob(rtl_glob))
    if not rtl_files:
        fail(f"no files match {rtl_glob}")
    source_text = {f: Path(f).read_text().splitlines() for f in rtl_files}

    for rule in rules:
        if "anchor" not in rule:
            continue
        first, last = rule["lines"]
        for source in fnmatch.filter(rtl_files, rule["glob"]):
            if not any(rule["anchor"].search(text) for text in source_text[source][first - 1:last]):
                fail(f"exclusion {rule['glob']} {rule['where']}: the regex is not on those lines")

    # PER FILE
    totals = {"line": [0, 0], "branch": [0, 0]}
    broken = []
    uncovered = []
    print(f"{'file':32} {'lines':>15} {'':>8} {'branches':>13} {'':>8} {'excl l/b':>9}")
    for source in rtl_files:
        counts = {"line": [0, 0, 0], "branch": [0, 0, 0]}
        missed_lines = []
        missed_branches = []
        for (name, line), count in lines.items():
            if name != source:
                continue
            rule = excluding_rule(rules, source, line, source_text[source])
            if rule:
                rule["lines_hit"] += 1
                counts["line"][2] += 1
                continue
            counts["line"][1] += 1
            if count > 0:
                counts["line"][0] += 1
            else:
                missed_lines.append(line)
        for (name, line, _, _), count in branches.items():
            if name != source:
                continue
            rule = excluding_rule(rules, source, line, source_text[source])
            if rule:
                rule["branches_hit"] += 1
                counts["branch"][2] += 1
                continue
            counts["branch"][1] += 1
            if count > 0:
                counts["branch"][0] += 1
            else:
                missed_branches.append(line)
        for kind in totals:
            totals[kind][0] += counts[kind][0]
            totals[kind][1] += counts[kind][1]
        if counts["line"][1] + counts["line"][2] == 0:
            if re.search(r"^\s*module\b", "\n".join(source_text[source]), re.M):
                broken.append(f"{source} holds a module but has no coverage points")
                note = "no points"
            else:
                note = "package without coverage points"
            print(f"{source:32} {note}")
            continue
        line_hit, line_total, line_excluded = counts["line"]
        branch_hit, branch_total, branch_excluded = counts["branch"]
        print(
            f"{source:32} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total)}"
            f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total)}"
            f" {line_excluded:4}/{branch_excluded:<4}"
        )
        if missed_lines:
            uncovered.append(f"{source} lines {','.join(ranges(missed_lines))}")
        if missed_branches:
            uncovered.append(f"{source} branches at lines {','.join(ranges(missed_branches))}")
    Path(uncovered_path).write_text("\n".join(uncovered) + "\n")

    # TOTAL
    line_hit, line_total = totals["line"]
    branch_hit, branch_total = totals["branch"]
    print(
        f"{'total':32} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total)}"
        f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total)}"
    )
    print(f"uncovered lines and branches listed in {uncovered_path}")

    # EXCLUSIONS APPLIED
    for rule in rules:
        print(f"excluded {rule['glob']} {rule['where']}: {rule['lines_hit']} lines, "
              f"{rule['branches_hit']} branches ({rule['reason']})")
        if rule["lines_hit"] + rule["branches_hit"] == 0:
            broken.append(f"exclusion {rule['glob']} {rule['where']} matches nothing")

    # COVER POINTS
    # Cover statements of the RTL and the benches, counted as Verilator user points, and the
    # bins of the benches' covergroups.
    user_hit = sum(1 for count in users.values() if count > 0)
    print(f"cover points hit: {user_hit}/{len(users)}")
    for (source, line, name), count in sorted(users.items()):
        if count == 0:
            broken.append(f"cover point {source}:{line} {name} never hit")
    if not users:
        broken.append("no cover points in the RTL or the benches, the plan's cover points are not measured")

    status = 0
    for item in broken:
        print(f"FAIL {item}")
        status = 1
    for kind, (hit, total) in totals.items():
        if total == 0 or 100.0 * hit / total < target:
            print(f"FAIL {kind} coverage {percent(hit, total).strip()} is below {target:.0f}%")
            status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
