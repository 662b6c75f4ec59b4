# an engine abort timed against a completion record, on the normal top-level build
TOP_HARNESS += dv/top/tests_abort.cpp
TOP_CASES   += engine-abort-record
