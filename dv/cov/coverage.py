#!/usr/bin/env python3

import argparse
import collections
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
COVER = re.compile(r"(\w+)\s*:\s*cover\s+property\b")
VAGUE_REASONS = re.compile(r"^\s*(not needed|unused|n/?a|none|todo|tbd|waived|unreachable)\.?\s*$", re.I)


class CoverageError(Exception):
    pass


def rtl_files(rtl_list):
    base = rtl_list.parent
    files = []
    for line in rtl_list.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("-") or line.startswith("+"):
            continue
        files.append((base / line).resolve().relative_to(ROOT).as_posix())
    return files


def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            raise CoverageError(f"unparsed coverage key {text!r}")
        fields[name] = value
    for name in ("f", "l", "page", "o"):
        if name not in fields:
            raise CoverageError(f"coverage key without {name}: {text!r}")
    return fields


def line_set(spec, fallback):
    lines = set()
    if not spec:
        return {fallback}
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_counts(paths, counted):
    """Sum counts per point over instances and runs: file, line, column, type, name."""
    points = {}
    runs_of = collections.defaultdict(set)
    for path in paths:
        run = path.name[: -len(".dat")]
        sources = set()
        text = path.read_text(errors="replace").splitlines()
        if not text or not text[0].startswith("# SystemC::Coverage"):
            raise CoverageError(f"{path}: not a coverage file")
        for number, line in enumerate(text[1:], 2):
            match = POINT.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = parse_key(match["key"])
            name = pathlib.Path(fields["f"])
            rel = (name if name.is_absolute() else ROOT / name).resolve()
            try:
                rel = rel.relative_to(ROOT).as_posix()
            except ValueError:
                continue
            if rel not in counted:
                continue
            if rel not in sources:
                sources.add(rel)
                if path.stat().st_mtime < (ROOT / rel).stat().st_mtime:
                    raise CoverageError(f"{path} is older than {rel}: run make test again")
            kind = fields["page"].split("/")[0]
            key = (rel, int(fields["l"]), int(fields.get("n", 0)), kind, fields["o"])
            entry = points.setdefault(key, dict(count=0, lines=set()))
            count = int(match["count"])
            entry["count"] += count
            entry["lines"] |= line_set(fields.get("S"), int(fields["l"]))
            if count:
                runs_of[key].add(run)
    return points, runs_of


def read_table(path, columns):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        cells = line.split("\t")
        if len(cells) != columns:
            raise CoverageError(f"{path}:{number}: {columns} tab-separated columns expected")
        reason = cells[-1].strip()
        if len(reason.split()) < 4 or VAGUE_REASONS.match(reason):
            raise CoverageError(f"{path}:{number}: the reason must say what makes it so")
        rows.append((number, [cell.strip() for cell in cells]))
    return rows


def excluded_lines(path):
    """Lines per file taken out of the figures, each row with its reason."""
    excluded = collections.defaultdict(set)
    rows = []
    for number, (rel, match, reason) in read_table(path, 3):
        source = ROOT / rel
        if not source.is_file():
            raise CoverageError(f"{path}:{number}: {rel} does not exist")
        text = source.read_text().splitlines()
        kind, _, pattern = match.partition(" ")
        lines = set()
        if kind == "line":
            lines = {index + 1 for index, body in enumerate(text) if pattern in body}
        elif kind == "region":
            # From the line that holds the pattern to the next `endif
            for index, body in enumerate(text):
                if pattern in body:
                    end = index
                    while end < len(text) and not text[end].strip().startswith("`endif"):
                        end += 1
                    lines.update(range(index + 1, end + 2))
        elif kind == "function":
            # The whole function of that name, to its endfunction
            for index, body in enumerate(text):
                if re.search(rf"\bfunction\b.*\b{re.escape(pattern)}\s*\(", body):
                    end = index
                    while end < len(text) and "endfunction" not in text[end]:
                        end += 1
                    lines.update(range(index + 1, end + 2))
        else:
            raise CoverageError(f"{path}:{number}: the match starts with line, region or function")
        if not lines:
            raise CoverageError(f"{path}:{number}: {match!r} matches nothing in {rel}")
        excluded[rel] |= lines
        rows.append((number, rel, lines, reason))
    return excluded, rows


def check_data(args, counted):
    data = pathlib.Path(args.data)
    paths = sorted(data.glob("*.dat")) if data.is_dir() else []
    errors = []
    for test in args.tests.split():
        if not any(path.name.startswith(test + ".") for path in paths):
            errors.append(f"no counts from {test} in {data}: run make test first")
    if "test-top" in args.tests.split():
        for run in args.top_runs.split():
            name, _, seed = run.partition(":")
            if not (data / f"test-top.{name}.{seed}.dat").is_file():
                errors.append(f"no counts from the top-level run {name} seed {seed}")
    return paths, errors


def cover_points(counted):
    found = []
    for rel in counted:
        text = (ROOT / rel).read_text()
        for match in COVER.finditer(text):
            found.append((rel, match.group(1), text.count("\n", 0, match.start()) + 1))
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--top-runs", default="")
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--bench-points", default="")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    counted = rtl_files(ROOT / args.rtl_list)
    paths, errors = check_data(args, counted)
    if errors:
        for error in errors:
            print(f"coverage: {error}")
        return 1
    bench = args.bench_points.split()
    points, runs_of = read_counts(paths, set(counted) | set(bench))
    excluded, exclusion_rows = excluded_lines(ROOT / args.exclusions)
    failures = []

    # Every module of the list must have been built into a counted run.
    for rel in counted:
        # Instances and continuous assignments alone carry no coverage point.
        if re.search(r"\balways", re.sub(r"//.*", "", (ROOT / rel).read_text())):
            if not any(key[0] == rel for key in points):
                failures.append(f"{rel}: no coverage points in any run")

    # LINES AND BRANCHES
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    used_exclusions = set()
    for key, entry in points.items():
        rel, line, _, kind, _ = key
        if kind == "v_user":
            continue
        for number in entry["lines"]:
            if number in excluded[rel]:
                used_exclusions.add((rel, number))
                continue
            line_hits[rel][number] = line_hits[rel].get(number, False) or entry["count"] > 0
        if kind == "v_branch":
            if line in excluded[rel]:
                used_exclusions.add((rel, line))
                continue
            branches[rel].append((key, entry["count"] > 0))
    for number, rel, lines, reason in exclusion_rows:
        if not any((rel, line) in used_exclusions for line in lines):
            failures.append(f"{args.exclusions}:{number}: excludes no coverage point in {rel}")

    report = []
    missed = []
    totals = [0, 0, 0, 0]
    report.append(f"{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for rel in counted:
        lines = line_hits.get(rel, {})
        hit_lines = sum(lines.values())
        file_branches = branches.get(rel, [])
        hit_branches = sum(hit for _, hit in file_branches)
        if not lines and not file_branches:
            continue
        totals = [
            totals[0] + hit_lines,
            totals[1] + len(lines),
            totals[2] + hit_branches,
            totals[3] + len(file_branches),
        ]
        report.append(
            f"{rel:44} {hit_lines:6}/{len(lines):<6} {percent(hit_lines, len(lines)):6.1f} "
            f"{hit_branches:6}/{len(file_branches):<6} {percent(hit_branches, len(file_branches)):6.1f}"
        )
        source = (ROOT / rel).read_text().splitlines()
        for number in sorted(number for number, hit in lines.items() if not hit):
            missed.append(f"{rel}:{number}: line: {source[number - 1].strip()}")
        for key, hit in sorted(file_branches):
            if not hit:
                missed.append(f"{rel}:{key[1]}: branch {key[4]}: {source[key[1] - 1].strip()}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    report.append(
        f"{'total':44} {totals[0]:6}/{totals[1]:<6} {line_total:6.1f} "
        f"{totals[2]:6}/{totals[3]:<6} {branch_total:6.1f}"
    )
    excluded_count = len(used_exclusions)
    report.append(f"excluded lines with a coverage point: {excluded_count} ({len(exclusion_rows)} rows)")
    report.append(f"runs merged: {len(paths)}")
    for name, value in (("lines", line_total), ("branches", branch_total)):
        if value < args.min:
            failures.append(f"{name}: {value:.1f}% is under the limit of {args.min:.0f}%")

    # COVER POINTS
    waivers = {}
    for number, (rel, label, reason) in read_table(ROOT / args.waivers, 3):
        waivers[(rel, label)] = (number, reason)
    user = collections.defaultdict(lambda: None)
    user_runs = collections.defaultdict(set)
    for key, entry in points.items():
        if key[3] == "v_user":
            user[(key[0], key[4])] = (user[(key[0], key[4])] or 0) + entry["count"]
            user_runs[(key[0], key[4])] |= runs_of.get(key, set())
    point_rows = []
    hit_count = 0
    declared = cover_points(counted + bench)
    for rel, label, line in declared:
        count = user[(rel, label)]
        waiver = waivers.pop((rel, label), None)
        if count is None:
            state = "not built"
            failures.append(f"{rel}:{line}: cover point {label} is in no counted build")
        elif count > 0:
            state = "hit"
            hit_count += 1
            if waiver:
                report.append(f"note: {label} is hit and its waiver ({args.waivers}:{waiver[0]}) can go")
        elif waiver:
            state = "waived: " + waiver[1]
        else:
            state = "not hit"
            failures.append(f"{rel}:{line}: cover point {label} not hit")
        runs = sorted(user_runs[(rel, label)])
        point_rows.append(f"{rel}\t{label}\t{count or 0}\t{state}\t{' '.join(runs)}")
    for (rel, label), (number, _) in waivers.items():
        failures.append(f"{args.waivers}:{number}: no cover point {label} in {rel}")
    report.append(f"cover points: {hit_count} of {len(declared)} hit")

    (out / "report.txt").write_text("\n".join(report) + "\n")
    (out / "missed.txt").write_text("\n".join(missed) + "\n")
    (out / "points.tsv").write_text("file\tpoint\tcount\tstate\truns\n" + "\n".join(point_rows) + "\n")
    print("\n".join(report))
    for row in point_rows:
        rel, label, count, state, _ = row.split("\t")
        if state != "hit":
            print(f"cover point {label} ({rel}): {state}")
    print(f"coverage: uncovered lines and branches in {out / 'missed.txt'}, cover points in {out / 'points.tsv'}")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if failures:
        return 1
    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, every cover point hit or waived")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: FAIL {error}")
        sys.exit(1)
