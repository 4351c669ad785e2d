#!/usr/bin/env python3
"""Merge Verilator coverage data, apply the waivers and check the coverage targets."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
PAGES = ("v_line", "v_branch", "v_user")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


class CheckError(Exception):
    pass


def shipped_files(list_path):
    files = []
    with open(list_path) as handle:
        for line in handle:
            name = line.split("//")[0].strip()
            if not name:
                continue
            if name.startswith(("rtl/macros/", "rtl/checkers/")):
                continue
            files.append(os.path.normpath(name))
    return files


def data_files(arguments):
    files = []
    for name in arguments:
        if name.endswith(".list"):
            if not os.path.isfile(name):
                raise CheckError(f"missing data list {name}")
            with open(name) as handle:
                files += [line.strip() for line in handle if line.strip()]
        else:
            files.append(name)
    if not files:
        raise CheckError("no data files given")
    return files


def read_points(path, root):
    """Yield (fields, count) for every point of one data file."""
    if not os.path.isfile(path):
        raise CheckError(f"missing data file {path}")
    with open(path, errors="strict") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            raise CheckError(f"{path}: unknown header '{header}'")
        for number, line in enumerate(handle, start=2):
            line = line.rstrip("\n")
            match = POINT_LINE.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: cannot parse '{line[:80]}'")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise CheckError(f"{path}:{number}: field without a value")
                fields[key] = value
            for key in ("f", "l", "page"):
                if key not in fields:
                    raise CheckError(f"{path}:{number}: no '{key}' field")
            page = fields["page"].split("/")[0]
            if page not in PAGES:
                raise CheckError(f"{path}:{number}: unexpected coverage type '{fields['page']}'")
            fields["page"] = page
            fields["f"] = os.path.normpath(os.path.relpath(os.path.join(root, fields["f"]), root)) \
                if not os.path.isabs(fields["f"]) else os.path.relpath(fields["f"], root)
            yield fields, int(match.group(2))


def line_span(fields):
    """Source lines of a point, from its S field where present."""
    spec = fields.get("S")
    if not spec:
        return {int(fields["l"])}
    lines = set()
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def user_name(fields):
    # The checker instance and anything above it differ between testbenches, so a cover
    # point is named by its checker instance, generate scope and label.
    path = fields.get("h", "")
    for escaped, plain in (("__DOT__", "."), ("__BRA__", "["), ("__KET__", "]")):
        path = path.replace(escaped, plain)
    scope = path.split(".")
    for index, part in enumerate(scope):
        if part.startswith("u_pds_") and part.endswith(("_chk", "_cov")):
            return ".".join([part[2:]] + scope[index + 1:])
    return os.path.splitext(os.path.basename(fields["f"]))[0] + "." + fields.get("o", "")


def read_waivers(path):
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not all(parts):
                raise CheckError(f"{path}:{number}: expected FILE | SOURCE TEXT | REASON")
            waivers.append((number, *parts))
    return waivers


def waived_lines(waivers, path):
    """Map each waiver to the one source line that holds its text."""
    lines = defaultdict(set)
    for number, source, text, _reason in waivers:
        if not os.path.isfile(source):
            raise CheckError(f"{path}:{number}: no file {source}")
        # ANCHOR >> TEXT names the first line holding TEXT after the one line holding ANCHOR.
        anchor, _, wanted = text.rpartition(">>")
        anchor, wanted = anchor.strip(), wanted.strip()
        with open(source) as handle:
            source_lines = handle.read().split("\n")
        start = 0
        if anchor:
            anchors = [index for index, line in enumerate(source_lines) if anchor in line]
            if len(anchors) != 1:
                raise CheckError(f"{path}:{number}: '{anchor}' found on {len(anchors)} lines of {source}")
            start = anchors[0] + 1
        hits = [index for index, line in enumerate(source_lines) if index >= start and wanted in line]
        if not hits or (not anchor and len(hits) != 1):
            raise CheckError(f"{path}:{number}: '{wanted}' found on {len(hits)} lines of {source}")
        lines[os.path.normpath(source)].add(hits[0] + 1)
    return lines


def read_plan_points(path):
    points = []
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            known = ""
            if len(parts) == 4 and parts[1] == "cover" and parts[3].startswith("known issue:"):
                known = parts.pop()[len("known issue:"):].strip()
            if len(parts) != 3 or parts[1] not in ("cover", "not measured") or not all(parts) or \
                    (len(line.split("|")) == 4 and not known):
                raise CheckError(f"{path}:{number}: expected POINT | cover | PATTERNS [| known issue: REASON], "
                                 "or POINT | not measured | REASON")
            points.append((*parts, known))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()
    root = os.getcwd()

    shipped = shipped_files(args.list)
    waivers = read_waivers(args.waivers)
    waived = waived_lines(waivers, args.waivers)
    plan = read_plan_points(args.points)
    files = data_files(args.data)

    # MERGE
    # Code points are merged over instances and testbenches by source position.
    code = defaultdict(int)
    user = defaultdict(int)
    for path in files:
        for fields, count in read_points(path, root):
            if fields["page"] == "v_user":
                user[user_name(fields)] += count
            else:
                key = (fields["f"], fields["page"], int(fields["l"]), fields.get("n", ""),
                       fields.get("o", ""), fields.get("S", ""))
                code[key] += count

    # PER FILE
    lines_all = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    unused_waivers = {(source, line) for source, lines in waived.items() for line in lines}
    for (source, page, line, _column, _comment, spec), count in code.items():
        if line in waived.get(source, ()):
            unused_waivers.discard((source, line))
            continue
        for number in line_span({"l": line, "S": spec}):
            lines_all[source][number] = lines_all[source].get(number, False) or count > 0
        if page == "v_branch":
            branches[source][0] += count > 0
            branches[source][1] += 1
    if unused_waivers:
        source, line = sorted(unused_waivers)[0]
        raise CheckError(f"waiver on {source}:{line} matches no coverage point")

    rows = []
    totals = [0, 0, 0, 0]
    for source in shipped:
        if not os.path.isfile(source):
            raise CheckError(f"{args.list} names a missing file {source}")
        line_hit = sum(lines_all[source].values())
        line_total = len(lines_all[source])
        branch_hit, branch_total = branches[source]
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        rows.append((source, line_hit, line_total, branch_hit, branch_total))
    unknown = sorted(set(lines_all) - set(shipped))
    if totals[1] == 0:
        raise CheckError("the data holds no line coverage of the shipped RTL")

    # A shipped file with processes but no coverage points was not simulated by any testbench.
    # Comments are left out, because a word in one is no process.
    unsimulated = []
    for source, line_hit, line_total, branch_hit, branch_total in rows:
        with open(source) as handle:
            text = re.sub(r"//[^\n]*|/\*.*?\*/", "", handle.read(), flags=re.S)
        has_process = re.search(r"\balways(_ff|_comb|_latch)?\b", text)
        if has_process and line_total == 0:
            unsimulated.append(source)
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])

    # COVER POINTS
    plan_rows = []
    plan_ok = True
    known_missed = 0
    for name, kind, detail, known in plan:
        if kind == "not measured":
            plan_rows.append((name, "not measured", detail))
            continue
        missed = []
        matched = 0
        for pattern in detail.split():
            names = [point for point in user if fnmatch.fnmatchcase(point, pattern)]
            if not names:
                raise CheckError(f"cover pattern {pattern} of '{name}' matches no cover point in the data")
            matched += len(names)
            missed += sorted(point for point in names if user[point] == 0)
        if missed and known:
            known_missed += 1
            state = f"missed {len(missed)} of {matched}, known issue"
            missed.append(f"({known})")
        else:
            plan_ok &= not missed
            state = f"hit ({matched} covers)" if not missed else f"MISSED {len(missed)} of {matched}"
            if known:
                state += ", listed as a known issue"
        plan_rows.append((name, state, " ".join(missed)))

    # REPORT
    out = []
    out.append(f"{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for source, line_hit, line_total, branch_hit, branch_total in rows:
        if line_total == 0 and branch_total == 0:
            out.append(f"{source:44} {'no code points':>13}")
            continue
        out.append(f"{source:44} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                   f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")
    out.append(f"{'total':44} {totals[0]:6}/{totals[1]:<6} {line_percent:6.1f} "
               f"{totals[2]:6}/{totals[3]:<6} {branch_percent:6.1f}")
    if unknown:
        out.append("not in the shipped list, left out: " + " ".join(unknown))
    out.append(f"{len(waivers)} waivers, {len(files)} data files")
    out.append("")
    out.append("cover points of the verification plan")
    for name, state, detail in plan_rows:
        out.append(f"  {state:32} {name}" + (f"\n      {detail}" if detail else ""))
    out.append(f"plan items missed as known issues: {known_missed}")
    out.append("")
    below = [row[0] for row in rows if (row[2] and percent(row[1], row[2]) < TARGET)
             or (row[4] and percent(row[3], row[4]) < TARGET)]
    out.append("files below target: " + (" ".join(below) if below else "none"))
    if unsimulated:
        out.append("files with processes that no testbench simulates: " + " ".join(unsimulated))
    verdict = []
    if unsimulated:
        verdict.append("shipped files not simulated")
    if line_percent < TARGET:
        verdict.append(f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%")
    if branch_percent < TARGET:
        verdict.append(f"branch coverage {branch_percent:.1f}% is below {TARGET:.0f}%")
    if not plan_ok:
        verdict.append("cover points of the plan missed")
    out.append("FAIL " + ", ".join(verdict) if verdict else "PASS")
    text = "\n".join(out) + "\n"

    # Unreached points of the shipped files, for choosing tests to add
    missed = sorted((source, line, page, comment) for (source, page, line, _column, comment, _spec), count
                    in code.items() if count == 0 and source in shipped and line not in waived.get(source, ()))
    with open(os.path.splitext(args.out)[0] + "_missed.txt", "w") as handle:
        for source, line, page, comment in missed:
            handle.write(f"{source}:{line} {page} {comment}\n")
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if verdict else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CheckError, OSError, ValueError, UnicodeDecodeError) as error:
        print(f"FAIL coverage check could not run: {error}")
        sys.exit(2)
