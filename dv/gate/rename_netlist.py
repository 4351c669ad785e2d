import re
import sys

# Gives every module of a netlist a suffix, so that the netlist can be built beside the RTL
# whose module names it shares. Cell and macro instances are left as they are.
MODULE = re.compile(r"^(\s*)module\s+(\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)")
INSTANCE = re.compile(r"^(\s*)(\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)(\s+(?:#\s*\(|\\|[A-Za-z_]))")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: rename_netlist.py NETLIST SUFFIX OUTPUT")
    netlist, suffix, output = sys.argv[1], sys.argv[2], sys.argv[3]

    with open(netlist) as handle:
        lines = handle.readlines()
    names = {match.group(2).strip() for match in map(MODULE.match, lines) if match}
    if not names:
        sys.exit(f"FAIL {netlist}: no module found")

    def renamed(name):
        return name.strip() + suffix + (" " if name.startswith("\\") else "")

    with open(output, "w") as handle:
        for line in lines:
            match = MODULE.match(line)
            if match:
                line = f"{match.group(1)}module {renamed(match.group(2))}{line[match.end():]}"
            else:
                match = INSTANCE.match(line)
                if match and match.group(2).strip() in names:
                    line = f"{match.group(1)}{renamed(match.group(2))}{line[match.end(2):]}"
            handle.write(line)
    print(f"{len(names)} modules renamed with the suffix {suffix}")


if __name__ == "__main__":
    main()
