"""Known-failing list of the tests."""
import collections
import pathlib

PATH = pathlib.Path(__file__).resolve().parent.parent / "known_failing.txt"

# A test of scope rate may fail only by missing a throughput target. Only the top-level
# testbench can tell such a miss from other errors, so the scope is refused for other tests.
SCOPES = ("rate", "any")
Entry = collections.namedtuple("Entry", "scope reason")


class ListError(Exception):
    """A line of the list that cannot be read."""


def read(path=PATH):
    """Test name (unit/<unit>, top/<test> or perf-toggle) to scope and reason."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 2)
        where = f"{path}:{number}: '{fields[0]}'"
        if len(fields) < 2:
            raise ListError(f"{where} has no scope and no reason")
        if fields[1] not in SCOPES:
            raise ListError(f"{where} needs a scope of {' or '.join(SCOPES)} before its reason, not '{fields[1]}'")
        if len(fields) < 3:
            raise ListError(f"{where} has no reason")
        if fields[1] == "rate" and not fields[0].startswith("top/"):
            raise ListError(f"{where} is not a top-level test, so scope rate cannot be checked for it")
        known[fields[0]] = Entry(fields[1], fields[2])
    return known
