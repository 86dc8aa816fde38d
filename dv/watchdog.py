"""Simulated-time watchdog: a test that runs past the limit fails.

Listed first in the test modules, so every test registered after it gets the
limit unless it sets its own. The limit is in simulated milliseconds
(SWR_WATCHDOG_MS, default 5, 500,000 cycles of a 10 ns clock). A test folder
can set its own limit in a file named watchdog_ms.
"""
import os

from cocotb import regression

LIMIT_MS = float(os.environ.get("SWR_WATCHDOG_MS", "5"))
_register_test = regression.RegressionManager.register_test


def _register_with_limit(self, test):
    if test.timeout is None:
        test.timeout = (LIMIT_MS, "ms")
    _register_test(self, test)


regression.RegressionManager.register_test = _register_with_limit
