import re
import sys
from collections import defaultdict

LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)")
WORST_PER_UNIT = 5


def unit_of(pin):
    name = pin.split("/")[0]
    if "." not in name:
        return "ports"
    return name.split(".")[0]


def register_of(pin):
    name = pin.split("/")[0]
    return re.sub(r"\$_[A-Z0-9_]+_$", "", name)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_units.py ENDPOINT_REPORT OUTPUT")
    report_path, out_path = sys.argv[1], sys.argv[2]

    # ENDPOINTS
    ends = []
    unparsed = 0
    with open(report_path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            match = LINE.match(line)
            if not match:
                unparsed += 1
                continue
            end, slack, start = match.group(1), float(match.group(2)), match.group(3)
            ends.append((slack, start, end))

    if unparsed or not ends:
        sys.exit(f"FAIL synthesis: {report_path} has {unparsed} unparsed lines and {len(ends)} endpoints")

    # GROUPS BY END UNIT AND BY CROSSING
    by_unit = defaultdict(list)
    crossings = defaultdict(lambda: [0, 0.0])
    for slack, start, end in ends:
        by_unit[unit_of(end)].append((slack, start, end))
        if slack < 0:
            key = (unit_of(start), unit_of(end))
            crossings[key][0] += 1
            crossings[key][1] = min(crossings[key][1], slack)

    lines = [f"{len(ends)} endpoints, slack in ps by ideal clocks and wires by fan-out", ""]
    lines.append(f"{'end unit':12} {'endpoints':>9} {'failing':>8} {'worst':>10} {'tns':>14}")
    order = sorted(by_unit, key=lambda unit: min(item[0] for item in by_unit[unit]))
    for unit in order:
        items = by_unit[unit]
        failing = [item[0] for item in items if item[0] < 0]
        lines.append(f"{unit:12} {len(items):9d} {len(failing):8d} {min(i[0] for i in items):10.1f} "
                     f"{sum(failing):14.1f}")

    lines += ["", "failing endpoints by start unit and end unit", ""]
    lines.append(f"{'start unit':12} {'end unit':12} {'failing':>8} {'worst':>10}")
    for (start_unit, end_unit), (count, worst) in sorted(crossings.items(), key=lambda kv: kv[1][1]):
        lines.append(f"{start_unit:12} {end_unit:12} {count:8d} {worst:10.1f}")

    # WORST PATHS OF EACH UNIT
    # One line for each start and end register, so that a bus shows once.
    for unit in order:
        lines += ["", f"worst paths ending in {unit}"]
        seen = set()
        shown = 0
        for slack, start, end in sorted(by_unit[unit]):
            key = (re.sub(r"\[\d+\]", "", register_of(start)), re.sub(r"\[\d+\]", "", register_of(end)))
            if key in seen:
                continue
            seen.add(key)
            lines.append(f"  {slack:9.1f}  {register_of(start)} -> {register_of(end)}")
            shown += 1
            if shown == WORST_PER_UNIT:
                break

    with open(out_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
