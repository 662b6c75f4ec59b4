# the span watchdog: a job's own errors and aborts end with their codes and no alarm
TOP_HARNESS += dv/top/tests_span.cpp
TOP_CASES   += span-own-errors
