import json
import sys


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: run_record.py EXIT_CODE RECORD STEP LOG")
    status, record_path, step, log_path = int(sys.argv[1]), sys.argv[2], sys.argv[3], sys.argv[4]

    try:
        with open(record_path) as handle:
            record = json.load(handle)
        end = record["end"]
        record_code = record["exit_code"]
        record_step = record["step"]
        reasons = record.get("reasons", [])
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"FAIL {record_path}: record unreadable ({error}), see {log_path}", file=sys.stderr)
        sys.exit(1)

    if record.get("schema") != "run-record/0" or record_code != status or record_step != step:
        print(f"FAIL {record_path}: record does not match the run "
              f"(exit {status}, record {record_code}, step {record_step})", file=sys.stderr)
        sys.exit(1)

    if status != 0 or end != "pass":
        print(f"FAIL {record_path}: {end}, exit {status}", file=sys.stderr)
        for reason in reasons:
            print(f"  {reason.get('code', '?')} {reason.get('detail', '')} {reason.get('place', '')}",
                  file=sys.stderr)
        print(f"  see {log_path}", file=sys.stderr)
        sys.exit(1)

    print(f"pass {record_path}: {record.get('claim', '')}")


if __name__ == "__main__":
    main()
