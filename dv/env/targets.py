"""Measured figures checked against the block's targets."""

import re

NAME = re.compile(r"^[a-z][a-z0-9_]*$")


class TargetMissed(AssertionError):
    """Every check of the test passed except the named targets."""

    def __init__(self, missed):
        self.targets = sorted(missed)
        details = " | ".join(missed[name] for name in self.targets)

        # scripts/run_tests.py reads the names back from this message
        super().__init__("targets %s missed: %s" % (",".join(self.targets), details))


class Targets:
    """Collects target misses, which are raised only once every other check has passed.

    dv/known_failures.txt can then waive a miss by its name, while a data
    error, a lost read, a hang or a checker failure of the same run still
    fails it.
    """

    def __init__(self, log=None):
        self.log = log
        self.missed = {}

    def check(self, name, ok, message):
        if not NAME.match(name):
            raise ValueError("target name %r is not lower case with underscores" % name)
        if ok:
            return
        if self.log:
            self.log.error("target %s missed: %s", name, message)
        self.missed[name] = message

    def raise_missed(self):
        if self.missed:
            raise TargetMissed(self.missed)
