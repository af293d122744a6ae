"""Cover points that need knowledge of the stimulus.

A test calls hit() when its record shows the case. The names go to
bench_covers.txt in the test's own folder, next to the simulator's
coverage.dat, where scripts/coverage.py reads them. The file is removed
when a test module imports this one, so that a rerun never shows the hits
of an earlier run."""

from pathlib import Path

FILE = Path("bench_covers.txt")

FILE.unlink(missing_ok=True)


def hit(name):
    with open(FILE, "a") as handle:
        handle.write(name + "\n")
