# an engine abort at every cycle around the completion records of a small mix, one run from reset per offset;
# the full sweep takes every record of every mix and a stride over the rest of the jobs, outside make ci
TOP_HARNESS += dv/top/tests_abort_sweep.cpp
TOP_CASES   += engine-abort-sweep engine-abort-sweep-full
TOP_LONG    += engine-abort-sweep-full
