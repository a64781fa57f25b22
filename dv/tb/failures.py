# ============================================================================
# failures.py : failures counted by checker and kind
# ============================================================================

KEPT_DETAILS = 40


class FailureTally:
    """Failures of one checker, counted by kind.

    Every failure is counted, while only the first KEPT_DETAILS details are
    kept for the log, so a kind that first fails late is still reported.
    """

    def __init__(self, checker):
        self.checker = checker
        self.kinds = {}
        self.details = []

    def add(self, kind, detail):
        detail = " ".join(str(detail).split())
        entry = self.kinds.setdefault(kind, [0, detail])
        entry[0] += 1
        if len(self.details) < KEPT_DETAILS:
            self.details.append(f"{kind}: {detail}")

    def __len__(self):
        return sum(count for count, _ in self.kinds.values())

    def __bool__(self):
        return bool(self.kinds)

    def lines(self):
        """One line per kind, `checker: kind: count, first detail`."""
        return [failure_line(self.checker, kind, count, first)
                for kind, (count, first) in self.kinds.items()]


def failure_line(checker, kind, count, first):
    times = "once" if count == 1 else f"{count} times"
    return f"{checker}: {kind}: {times}, first {first}"


def tally(checker, failures):
    """A FailureTally of `checker` holding the (kind, detail) pairs of `failures`."""
    result = FailureTally(checker)
    for kind, detail in failures:
        result.add(kind, detail)
    return result


def raise_failures(lines):
    """Fail the test with every line, one failure kind of one checker each."""
    if lines:
        raise AssertionError("\n".join(lines))
