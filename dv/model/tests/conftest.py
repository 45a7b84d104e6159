# Model test configuration

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

RESULTS = {}


def pytest_terminal_summary(terminalreporter):
    stats = terminalreporter.stats
    RESULTS["passed"] = len(stats.get("passed", []))
    RESULTS["failed"] = len(stats.get("failed", [])) + len(stats.get("error", []))


def pytest_unconfigure(config):
    # Print the summary line last, after pytest's own
    if RESULTS:
        print(f"{RESULTS['passed']} passed, {RESULTS['failed']} failed", flush=True)
