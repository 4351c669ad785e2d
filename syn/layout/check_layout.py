import re
import sys
from pathlib import Path

SECTIONS = ["cells", "area", "routed", "setup WC", "hold WC", "setup BC", "hold BC", "unconstrained", "end"]
SLACK = re.compile(r"\s(-?[0-9]+(?:\.[0-9]+)?) \((VIOLATED|MET)\)\s*$")
AREA = re.compile(r"Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization")


def read_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("## "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None and line.strip():
            sections[name].append(line.rstrip())
    return sections


# Only endpoint lines carry the MET or VIOLATED tag. A miss of less than 0.05 ps prints as
# 0.0 (VIOLATED), so the tag decides the verdict and the figure only reports it.
def worst_slack(lines):
    slacks = []
    violated = False
    for line in lines:
        if "(MET)" not in line and "(VIOLATED)" not in line:
            continue
        match = SLACK.search(line)
        if not match:
            raise ValueError(line)
        slacks.append(float(match.group(1)))
        violated = violated or match.group(2) == "VIOLATED"
    return (min(slacks), violated) if slacks else (None, False)


def failing_endpoints(path):
    counts = {}
    kind = None
    for line in path.read_text().splitlines():
        if line.startswith("## "):
            kind = line[3:].strip()
            counts[kind] = 0
        elif kind and "(VIOLATED)" in line and not line.rstrip().endswith("slack (VIOLATED)"):
            counts[kind] += 1
    return counts


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: check_layout.py REPORTS_DIR UNIT SUMMARY")
    reports, unit, summary_path = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    problems = []

    # REPORTS
    signoff = reports / "signoff.rpt"
    drc = reports / "5_route_drc.rpt"
    paths = reports / "signoff_paths.rpt"
    for report in (signoff, drc, paths):
        if not report.is_file():
            sys.exit(f"FAIL {unit}: {report} missing")
    sections = read_sections(signoff)
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        sys.exit(f"FAIL {unit}: {signoff} lacks the sections {', '.join(missing)}")

    # CELLS AND AREA
    counts = dict(line.split() for line in sections["cells"])
    area = AREA.search(" ".join(sections["area"]))
    if not area or not {"logic", "macros"} <= counts.keys():
        sys.exit(f"FAIL {unit}: cell count or area unreadable in {signoff}")

    # ROUTING
    open_nets = re.search(r"nets without wires ([0-9]+)", " ".join(sections["routed"]))
    if not open_nets:
        sys.exit(f"FAIL {unit}: routed section unreadable in {signoff}")
    if int(open_nets.group(1)):
        problems.append(f"{open_nets.group(1)} nets without wires")
    drc_count = sum(1 for line in drc.read_text().splitlines() if line.startswith("violation type:"))
    if drc_count:
        problems.append(f"{drc_count} router DRC violations")

    # TIMING
    slacks = {}
    for name in ("setup WC", "hold WC", "setup BC", "hold BC"):
        try:
            slack, violated = worst_slack(sections[name])
        except ValueError as error:
            sys.exit(f"FAIL {unit}: unreadable slack in section {name} of {signoff}: {error}")
        if slack is None:
            sys.exit(f"FAIL {unit}: no endpoint in section {name} of {signoff}")
        slacks[name] = slack
        if violated or slack < 0:
            problems.append(f"{name} slack {slack:.1f} ps")
    failing = failing_endpoints(paths)
    missing = [kind for kind in ("max WC", "min WC", "max BC", "min BC") if kind not in failing]
    if missing:
        sys.exit(f"FAIL {unit}: {paths} lacks the sections {', '.join(missing)}")
    for kind, count in failing.items():
        if count:
            problems.append(f"{count} failing endpoints ({kind}) in {paths.name}")
    if sections["unconstrained"]:
        problems.append("constraints leave ports or endpoints untimed: " + "; ".join(sections["unconstrained"][:4]))

    # SUMMARY
    figures = [
        ("unit", unit),
        ("cells", counts["logic"]),
        ("macros", counts["macros"]),
        ("area_um2", area.group(1)),
        ("utilization_percent", area.group(2)),
        ("setup_wc_ps", f"{slacks['setup WC']:.1f}"),
        ("hold_wc_ps", f"{slacks['hold WC']:.1f}"),
        ("setup_bc_ps", f"{slacks['setup BC']:.1f}"),
        ("hold_bc_ps", f"{slacks['hold BC']:.1f}"),
        ("failing_setup_wc", failing["max WC"]),
        ("failing_hold_bc", failing["min BC"]),
        ("drc", drc_count),
        ("open_nets", open_nets.group(1)),
        ("result", "fail" if problems else "pass"),
    ]
    summary_path.write_text("".join(f"{key} {value}\n" for key, value in figures))
    print(" ".join(f"{key}={value}" for key, value in figures))
    if problems:
        print(f"FAIL {unit}: " + ", ".join(problems))
        sys.exit(1)


if __name__ == "__main__":
    main()
