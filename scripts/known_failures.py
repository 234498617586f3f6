"""Known failures list"""

from pathlib import Path

KNOWN_FAILURES = Path(__file__).resolve().parent.parent / "dv" / "known_failures.txt"


def read_known_failures(path=KNOWN_FAILURES):
    """Map each listed test case to its reason.

    A missing list excuses nothing. A line that names a case without a reason
    stops the caller, so that a damaged list never counts a failure as known.
    """
    path = Path(path)
    listed = {}
    if not path.exists():
        return listed
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise ValueError(f"{path}:{number}: {fields[0]} is listed without a reason")
        listed[fields[0]] = fields[1]
    return listed
