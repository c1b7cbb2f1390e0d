#!/usr/bin/env python3
# ============================================================================
# report.py : figures of the home node synthesis runs
# ============================================================================
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import report  # noqa: E402

# The snoop filter sits in SRAM macros and the line buffers in register
# files, so every fake macro of the platform is counted.
report.MACRO_PREFIX = "fake"


def main():
    if len(sys.argv) < 2:
        print("usage: report.py build=reports_dir ...", file=sys.stderr)
        return 2
    try:
        for argument in sys.argv[1:]:
            build, _, folder = argument.partition("=")
            if not folder:
                raise report.ReportError(f"argument '{argument}' is not build=reports_dir")
            report.report_synth(f"hn {build}", Path(folder))
    except report.ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
