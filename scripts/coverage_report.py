"""Coverage merge and report"""

import json
import re
import shutil
import subprocess
from collections import defaultdict
from pathlib import Path

TARGET_LINES = 90.0
TARGET_BRANCHES = 90.0

# Decision outcomes of if, else, case items and the conditional operator
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_ONLY_KINDS = {"block"}

BLOCK_LIMIT = 5

# Verilator 5.052 places the counter of a branch that ends in a return after the
# return, so such a branch never counts even when it runs. Mark them in the report.
RETURN_LINE = re.compile(r"^\s*([\w', ]+:\s*)?(begin\s+)?return\b")


class CoverageError(Exception):
    pass


def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_points(path):
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if match is None:
            raise CoverageError(f"{path}:{number}: unparsed coverage line")
        points.append((match.group(1), parse_key(match.group(1)), int(match.group(2))))
    return points


def statement_lines(fields):
    # S lists the statement lines of a point, as ranges and single lines
    lines = set()
    for part in filter(None, fields.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(fields["l"])}


def source_path(name, root):
    path = Path(name)
    return path if path.is_absolute() else (root / path).resolve()


def rtl_files(root):
    return sorted((root / "rtl").glob("*.sv"))


def compiled_files(models, root):
    compiled = set()
    for model in models:
        depend = model / "Vtop__ver.d"
        if not depend.exists():
            continue
        text = depend.read_text().replace("\\\n", " ")
        for word in text.split():
            if word.endswith(".sv") or word.endswith(".v"):
                compiled.add(source_path(word, root))
    return compiled


def construct_spans(text, keyword):
    # Find each KEYWORD ... endKEYWORD block, by line numbers
    spans = []
    first = None
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split("//")[0].split()
        if first is None and words and words[0] == keyword:
            first = number
        if first is not None and re.search(rf"\bend{keyword}\b", line.split("//")[0]):
            spans.append((first, number))
            first = None
    return spans


def function_span(text, name):
    header = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    spans = []
    for first, last in construct_spans(text, "function"):
        if header.match(text.splitlines()[first - 1]):
            spans.append((first, last))
    return spans


def load_exclusions(root):
    # Each rule gives its kind, files, text and reason, separated by " | "
    path = root / "dv" / "coverage_exclusions.txt"
    if not path.exists():
        raise CoverageError(f"{path} is missing")
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 4 or not all(parts):
            raise CoverageError(f"{path}:{number}: expected 'kind | file | text | reason'")
        kind, pattern, anchor, reason = parts
        sources = sorted(root.glob(pattern))
        if not sources:
            raise CoverageError(f"{path}:{number}: no file matches {pattern}")

        # Resolve the rule to line numbers in today's sources
        lines = []
        for source in sources:
            text = source.read_text(errors="replace")
            if kind == "line":
                spans = [
                    (index, index) for index, item in enumerate(text.splitlines(), 1) if item.strip() == anchor
                ]
            elif kind == "function":
                spans = function_span(text, anchor)
            elif kind == "construct":
                spans = construct_spans(text, anchor)
            else:
                raise CoverageError(f"{path}:{number}: unknown kind '{kind}'")
            if kind != "construct" and len(spans) != 1:
                raise CoverageError(f"{path}:{number}: {kind} '{anchor}' matches {len(spans)} places in {pattern}")
            for first, last in spans:
                lines += [(source.resolve(), line_number) for line_number in range(first, last + 1)]
        if not lines:
            raise CoverageError(f"{path}:{number}: {kind} '{anchor}' matches nothing in {pattern}")
        rules.append({"label": f"{path.name}:{number}", "kind": kind, "text": anchor, "reason": reason, "lines": lines})
    return rules


def analyse(points, root, exclusions):
    excluded = defaultdict(set)
    inside = defaultdict(set)
    for rule in exclusions:
        for source, line in rule["lines"]:
            excluded[source].add(line)
            if rule["kind"] != "line":
                inside[source].add(line)

    # Drop every line of the points that start inside an excluded function or construct
    used = set()
    for _, fields, _ in points:
        source = source_path(fields["f"], root)
        if int(fields["l"]) in inside[source]:
            lines = statement_lines(fields) | {int(fields["l"])}
            used.update((source, line) for line in lines)
            excluded[source].update(lines)

    line_hits = defaultdict(lambda: defaultdict(int))
    branch_hits = defaultdict(lambda: defaultdict(int))
    branch_bodies = defaultdict(dict)
    kept = []
    for key, fields, count in points:
        source = source_path(fields["f"], root)
        if source.parent != root / "rtl":
            continue
        kind = fields.get("o", "")
        if kind not in BRANCH_KINDS and kind not in LINE_ONLY_KINDS:
            raise CoverageError(f"{fields['f']}:{fields['l']}: unknown coverage point kind '{kind}'")
        body = statement_lines(fields)
        lines = body | {int(fields["l"])}

        if int(fields["l"]) in inside[source]:
            continue

        # Leave out excluded lines, and branches whose every statement is excluded
        skipped = lines & excluded[source]
        used.update((source, line) for line in skipped)
        lines -= excluded[source]
        if not lines or body <= excluded[source]:
            continue
        kept.append((key, count))
        for line in lines:
            line_hits[source][line] += count
        if kind in BRANCH_KINDS:
            branch = (int(fields["l"]), int(fields.get("n", 0)), kind)
            branch_hits[source][branch] += count
            branch_bodies[source][branch] = min(body)

    # Note the rules that remove no coverage point of this run's models
    # CI leaves out the unit models that take minutes to build, and some rules cover only their points.
    for rule in exclusions:
        rule["used"] = sorted(item for item in rule["lines"] if item in used)
    return line_hits, branch_hits, branch_bodies, kept, excluded


def write_data(kept, path):
    totals = defaultdict(int)
    for key, count in kept:
        totals[key] += count
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for key in sorted(totals):
            out.write(f"C '{key}' {totals[key]}\n")


def run_tool(command, log_path):
    with open(log_path, "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        raise CoverageError(f"{' '.join(command[:2])} failed, see {log_path}")


def info_lines(path, root):
    # Read the line records of the lcov file written by verilator_coverage
    lines = defaultdict(dict)
    source = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            source = source_path(text[3:], root)
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            lines[source][int(number)] = int(count)
    return lines


def uncovered_blocks(hits, text):
    # Merge uncovered lines separated only by lines without coverage points
    blocks = []
    current = None
    for line in sorted(hits):
        if hits[line] == 0:
            if current is None:
                current = [line, line, 1]
            else:
                current[1] = line
                current[2] += 1
        elif current is not None:
            blocks.append(current)
            current = None
    if current is not None:
        blocks.append(current)
    blocks.sort(key=lambda block: (-block[2], block[0]))
    return blocks


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(data_files, other_files, models, build, root):
    build = Path(build)
    lines_out = []

    def emit(text=""):
        print(text)
        lines_out.append(text)

    try:
        if not data_files:
            raise CoverageError("no coverage data to merge")
        tool = shutil.which("verilator_coverage")
        if tool is None:
            raise CoverageError("verilator_coverage not found on PATH")

        # Merge the data of the passing tests
        merged = build / "merged.dat"
        run_tool([tool, "--write", str(merged)] + [str(path) for path in data_files], build / "merge.log")
        print(f"coverage: merged {len(data_files)} data files into {merged}")

        # Count the points that only failed tests reached as never hit
        points = read_points(merged)
        for path in other_files:
            points += [(key, fields, 0) for key, fields, _ in read_points(path)]

        # Keep the RTL points that are not excluded
        exclusions = load_exclusions(root)
        line_hits, branch_hits, branch_bodies, kept, excluded = analyse(points, root, exclusions)
        rtl_data = build / "rtl.dat"
        write_data(kept, rtl_data)

        # Annotate sources and write lcov records
        annotated = build / "annotated"
        if annotated.exists():
            shutil.rmtree(annotated)
        run_tool(
            [tool, "--annotate", str(annotated), "--annotate-min", "1", "--annotate-all", str(rtl_data)],
            build / "annotate.log",
        )
        info = build / "rtl.info"
        run_tool([tool, "--write-info", str(info), str(rtl_data)], build / "info.log")
        lcov_lines = info_lines(info, root)
    except CoverageError as error:
        print(f"coverage: {error}")
        return False

    compiled = compiled_files(models, root)
    ok = True
    rows = []
    totals = [0, 0, 0, 0]
    for source in rtl_files(root):
        name = source.relative_to(root).as_posix()
        hits = line_hits.get(source, {})
        branches = branch_hits.get(source, {})

        # Cross-check the line count with the lcov records
        recorded = {line: count for line, count in lcov_lines.get(source, {}).items() if line not in excluded[source]}
        if set(recorded) != set(hits) or any((recorded[n] > 0) != (hits[n] > 0) for n in hits):
            print(f"coverage: {name}: line records disagree with verilator_coverage")
            ok = False
        if source not in compiled:
            rows.append((name, None))
            ok = False
            continue
        figures = (
            sum(count > 0 for count in hits.values()),
            len(hits),
            sum(count > 0 for count in branches.values()),
            len(branches),
        )
        totals = [total + value for total, value in zip(totals, figures)]
        rows.append((name, figures))

    # Print the table
    emit(f"{'file':34s} {'lines':>13s} {'':>7s} {'branches':>13s} {'':>7s}")
    for name, figures in rows:
        if figures is None:
            emit(f"{name:34s} {'not simulated by any test':>43s}")
            continue
        line_hit, line_total, branch_hit, branch_total = figures
        emit(
            f"{name:34s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total):6.1f}% "
            f"{branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total):6.1f}%"
        )
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    emit(
        f"{'total':34s} {totals[0]:6d}/{totals[1]:<6d} {line_percent:6.1f}% "
        f"{totals[2]:6d}/{totals[3]:<6d} {branch_percent:6.1f}%"
    )
    emit(f"{'target':34s} {'':13s} {TARGET_LINES:6.1f}% {'':13s} {TARGET_BRANCHES:6.1f}%")
    met = line_percent >= TARGET_LINES and branch_percent >= TARGET_BRANCHES
    emit(f"line and branch target {'met' if met else 'MISSED'}: lines {line_percent:.1f}%, "
         f"branches {branch_percent:.1f}%")
    for rule in exclusions:
        unused = "" if rule["used"] else ", no model of this run has a coverage point there"
        emit(f"excluded by {rule['label']} ({rule['kind']} {rule['text']}): {len(rule['used'])} lines{unused}")

    # List the largest uncovered blocks and the missed branches of each file
    details = ["", "Largest uncovered blocks and missed branches ('r' marks a return that Verilator never counts)"]
    summary = {"files": {}, "total": {}}
    uncounted = [0, 0]
    for source in rtl_files(root):
        name = source.relative_to(root).as_posix()
        text = source.read_text(errors="replace").splitlines()

        def is_return(line):
            return 0 < line <= len(text) and RETURN_LINE.match(text[line - 1]) is not None

        hits = line_hits.get(source, {})
        blocks = uncovered_blocks(hits, text) if hits else []
        bodies = branch_bodies.get(source, {})
        missed = sorted(branch for branch, count in branch_hits.get(source, {}).items() if count == 0)
        uncounted[0] += sum(count == 0 and is_return(line) for line, count in hits.items())
        uncounted[1] += sum(is_return(bodies[branch]) for branch in missed)
        if blocks or missed:
            details.append(f"{name}:")
        for first, last, count in blocks[:BLOCK_LIMIT]:
            span = f"{first}" if first == last else f"{first}-{last}"
            mark = " r" if is_return(first) else ""
            details.append(f"    lines {span:>9s} ({count} uncovered){mark}: {text[first - 1].strip()[:60]}")
        if missed:
            listed = ", ".join(
                f"{line} {kind}{' r' if is_return(bodies[(line, column, kind)]) else ''}"
                for line, column, kind in missed[:12]
            )
            more = f" and {len(missed) - 12} more" if len(missed) > 12 else ""
            details.append(f"    missed branches: {listed}{more}")
        summary["files"][name] = {
            "lines": [sum(c > 0 for c in hits.values()), len(hits)],
            "branches": [
                sum(c > 0 for c in branch_hits.get(source, {}).values()),
                len(branch_hits.get(source, {})),
            ],
            "blocks": [[first, last, count] for first, last, count in blocks],
        }
    emit(
        f"{uncounted[0]} uncovered lines and {uncounted[1]} missed branches are returns inside branches, "
        "which Verilator never counts, so the figures are a lower bound"
    )
    summary["total"] = {"lines": totals[:2], "branches": totals[2:], "met": met}

    # List every excluded line with its rule
    details += ["", "Excluded lines"]
    for rule in exclusions:
        details.append(f"{rule['label']} {rule['kind']} {rule['text']}: {rule['reason']}")
        by_file = defaultdict(list)
        for source, line in rule["used"]:
            by_file[source.relative_to(root).as_posix()].append(line)
        for name, numbers in sorted(by_file.items()):
            details.append(f"    {name}: {', '.join(str(number) for number in numbers)}")

    report_path = build / "report.txt"
    report_path.write_text("\n".join(lines_out + details) + "\n")
    (build / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    print(f"coverage: report in {report_path}, annotated sources in {build / 'annotated'}")
    return ok and met
