"""Failure count and report lines of a check script."""


class Failures:
    def __init__(self, test, seed, shown=200):
        self.test = test
        self.seed = seed
        self.shown = shown
        self.count = 0

    def mismatch(self, cycle, expected, seen):
        self.count += 1
        if self.count <= self.shown:
            print(f"MISMATCH ({self.test}, {self.seed}, {cycle}, {expected}, {seen})")

    def differs(self, cycle, what, expected, seen):
        self.mismatch(cycle, f"{what}: {expected}", seen)

    def error(self, message):
        self.count += 1
        print(f"ERROR ({self.test}, {self.seed}): {message}")
