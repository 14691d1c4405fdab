"""Simulator log lines"""

import re

# A check, an assertion or a watchdog that failed while the test ran. The
# simulator prints each as one line and then its time and scope on the
# next, which a $display cannot give by accident.
RUN_FAILURE = re.compile(r"(ERROR|FATAL): \S+:\d+: ")
RUN_FAILURE_SCOPE = re.compile(r"\s+Time: \d+\s+Scope: \S")

# A file that could not be read, compiled or elaborated
BUILD_ERROR = re.compile(r"\S+:\d+: error: ")
