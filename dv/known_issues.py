"""Reader of the known-issues list, shared by the test, coverage and mutant runners."""
import collections
import pathlib
import re

KINDS = ("test", "mutant", "target", "feature", "weakness")
ENTRY = re.compile(r"^(\w+) ([\w.+-]+): (\S.*)$")


def read(path):
    """Entries by kind, as {kind: {name: reason}}.

    A line that is neither a comment nor an entry of a known kind raises ValueError, so a
    mistyped line never waives anything.
    """
    entries = collections.defaultdict(dict)
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = ENTRY.match(line)
        if not match or match.group(1) not in KINDS:
            raise ValueError(f"{path}:{number}: not '<{'|'.join(KINDS)}> <name>: <reason>'")
        kind, name, reason = match.groups()
        if name in entries[kind]:
            raise ValueError(f"{path}:{number}: {kind} {name} is listed twice")
        entries[kind][name] = reason
    return entries


def tests(path):
    return read(path)["test"]


def mutants(path):
    return read(path)["mutant"]


def target(path, name):
    """Reason of a listed missed target, or None."""
    return read(path)["target"].get(name)
