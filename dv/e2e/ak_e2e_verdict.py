"""Ackee-PDC failures and verdict of the top-level checks"""


class Checks:
    """Failures of one run, each reported as it is found."""

    def __init__(self, report):
        self.report = report
        self.errors = []

    def fail(self, text):
        self.errors.append(text)
        self.report(f"FAIL: {text}")

    def marker(self, name):
        """Cycles of the phase notes whose text begins with the words of name."""
        words = name.split()
        return [int(fields[0]) for fields in self.notes["P"] if fields[1:len(words) + 1] == words]


def verdict(errors, report, listed=0):
    """Report the first failures not yet reported, then the verdict, and return the exit code."""
    for error in errors[:listed]:
        report(f"FAIL: {error}")
    if errors:
        print(f"TEST FAILED: {len(errors)} check failures")
        return 1
    report("all checks passed")
    return 0
