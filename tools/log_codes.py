import re
import sys


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: log_codes.py LOG CODE [CODE..]")
    log_path, codes = sys.argv[1], set(sys.argv[2:])

    try:
        with open(log_path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"FAIL {log_path}: log unreadable ({error})", file=sys.stderr)
        sys.exit(1)

    pattern = re.compile(r"^(?:Warning|ERROR): \[([A-Z]+-\d+)\]")
    found = [line for line in lines if (match := pattern.match(line)) and match.group(1) in codes]
    if found:
        print(f"FAIL {log_path}: {len(found)} messages of {' '.join(sorted(codes))}", file=sys.stderr)
        for line in found:
            print(f"  {line}", file=sys.stderr)
        sys.exit(1)

    print(f"pass {log_path}: no message of {' '.join(sorted(codes))}")


if __name__ == "__main__":
    main()
