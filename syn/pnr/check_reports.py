"""Reads the reports of one layout of the stock flow and fails on a missing
report, section or figure, or on any violation.

usage: check_reports.py WORK_HOME DESIGN [MODULE]

DESIGN names the layout's results, MODULE its top module where that differs.
"""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
FINISH_SECTIONS = (
    "finish report_tns",
    "finish report_worst_slack",
    "finish report_check_types -max_slew -max_cap -max_fanout -violators",
)


LIMITS = ("max_slew", "max_capacitance", "max_fanout")
CLOCK_PORTS = ("clk",)


class Check:
    def __init__(self):
        self.failures = []

    def fail(self, text):
        self.failures.append(text)
        print(f"FAIL: {text}")


def read_json(check, path):
    if not path.is_file():
        check.fail(f"missing report {path}")
        return {}
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as err:
        check.fail(f"unreadable report {path}: {err}")
        return {}


def figure(check, metrics, key, where):
    if key not in metrics:
        check.fail(f"no {key} in {where}")
        return None
    return metrics[key]


def module_ports(check, netlist, design):
    """Port names of the design's module, each bit of a bus on its own."""
    if not netlist.is_file():
        check.fail(f"missing netlist {netlist}")
        return None
    text = netlist.read_text(errors="replace")
    m = re.search(r"\bmodule\s+" + re.escape(design) + r"\s*\((.*?)\);(.*?)\bendmodule", text, re.S)
    if not m:
        check.fail(f"no module {design} in {netlist}")
        return None
    ports = {"input": set(), "output": set()}
    for decl in re.finditer(r"^\s*(input|output)\s+(\[(\d+):(\d+)\]\s*)?([^;]+);", m.group(2), re.M):
        kind, bus, hi, lo, names = decl.groups()
        for name in names.split(","):
            name = name.strip().lstrip("\\")
            if bus:
                a, b = int(hi), int(lo)
                for i in range(min(a, b), max(a, b) + 1):
                    ports[kind].add(f"{name}[{i}]")
            else:
                ports[kind].add(name)
    return ports


def port_budget(check, netlist, sdc, design):
    """Counts the ports that lack a min or a max delay against a virtual clock
    with a source latency in the final constraints."""
    ports = module_ports(check, netlist, design)
    if ports is None:
        return None
    if not sdc.is_file():
        check.fail(f"missing constraints {sdc}")
        return None
    text = sdc.read_text(errors="replace")
    virtual = set(re.findall(r"^create_clock -name (\S+) -period [0-9.]+\s*$", text, re.M))
    if not virtual:
        check.fail(f"no virtual clock in {sdc}")
    for clock in virtual:
        if not re.search(r"^set_clock_latency -source .*\{" + re.escape(clock) + r"\}", text, re.M):
            check.fail(f"no source latency on the virtual clock {clock} in {sdc}")
    seen = {}
    pattern = r"^set_(input|output)_delay\s+(-?[0-9.]+)\s+-clock \[get_clocks \{(\S+)\}\]\s+(.*?)\[get_ports \{(.*?)\}\]"
    for m in re.finditer(pattern, text, re.M):
        kind, _, clock, options, port = m.groups()
        if clock not in virtual:
            continue
        sides = [side for side in ("min", "max") if f"-{side}" in options.split()] or ["min", "max"]
        for side in sides:
            seen.setdefault((kind, port.lstrip("\\")), set()).add(side)
    missing = 0
    for kind in ("input", "output"):
        for port in sorted(ports[kind]):
            if kind == "input" and port in CLOCK_PORTS:
                continue
            sides = seen.get((kind, port), set())
            if sides != {"min", "max"}:
                missing += 1
                if missing <= 10:
                    check.fail(f"{kind} {port} has no {' and '.join(sorted({'min', 'max'} - sides))} delay")
    if missing > 10:
        check.fail(f"{missing - 10} more ports without a min or max delay")
    if not ports["input"] and not ports["output"]:
        check.fail(f"no ports of {design} in {netlist}")
    return missing


def seconds(text):
    parts = [float(p) for p in text.split(":")]
    total = 0.0
    for part in parts:
        total = total * 60 + part
    return total


def run_time(check, logs):
    total = 0.0
    found = 0
    for log in sorted(logs.glob("[0-9]*.log")):
        for line in log.read_text(errors="replace").splitlines():
            m = re.match(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec", line)
            if m:
                total += seconds(m.group(1))
                found += 1
    if found == 0:
        check.fail(f"no step times in {logs}")
    return total


def main():
    if len(sys.argv) not in (3, 4):
        print(__doc__)
        return 2
    work, design = Path(sys.argv[1]), sys.argv[2]
    module = sys.argv[3] if len(sys.argv) == 4 else design
    reports = work / "reports" / PLATFORM / design / VARIANT
    logs = work / "logs" / PLATFORM / design / VARIANT
    check = Check()

    finish = reports / "6_finish.rpt"
    if not finish.is_file():
        check.fail(f"missing report {finish}")
    else:
        text = finish.read_text(errors="replace")
        for section in FINISH_SECTIONS:
            if section not in text:
                check.fail(f"no section '{section}' in {finish}")

    route = read_json(check, logs / "5_2_route.json")
    drc = figure(check, route, "detailedroute__route__drc_errors", "5_2_route.json")
    if drc is not None and drc != 0:
        check.fail(f"{drc} router DRC violations")

    final = read_json(check, logs / "6_report.json")
    cells = figure(check, final, "finish__design__instance__count__stdcell", "6_report.json")
    macros = figure(check, final, "finish__design__instance__count__macros", "6_report.json")
    area = figure(check, final, "finish__design__instance__area", "6_report.json")
    util = figure(check, final, "finish__design__instance__utilization", "6_report.json")
    for key in ("max_slew", "max_cap", "max_fanout"):
        count = figure(check, final, f"finish__timing__drv__{key}", "6_report.json")
        if count is not None and count != 0:
            check.fail(f"{count} {key} violations")

    slack = {}
    limits = {}
    routed = None
    signoff = reports / "6_signoff.rpt"
    if not signoff.is_file():
        check.fail(f"missing report {signoff}")
    else:
        for line in signoff.read_text().splitlines():
            words = line.split()
            if len(words) == 4 and words[0] == "slack":
                try:
                    slack[(words[1], words[2])] = float(words[3])
                except ValueError:
                    check.fail(f"{signoff}: no {words[2]} path at {words[1]}")
            elif len(words) == 3 and words[0] == "violations":
                try:
                    limits[words[1]] = int(words[2])
                except ValueError:
                    check.fail(f"{signoff}: unparsed line '{line}'")
            elif len(words) == 2 and words[0] == "routed":
                routed = words[1] == "1"
            else:
                check.fail(f"{signoff}: unparsed line '{line}'")
    if routed is None:
        check.fail(f"no routing state in {signoff}")
    elif not routed:
        check.fail("nets left unrouted")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            value = slack.get((corner, kind))
            if value is None:
                check.fail(f"no {kind} slack at {corner} in {signoff}")
            elif value < 0:
                check.fail(f"{kind} slack {value:.1f} ps at {corner}")

    for key in LIMITS:
        count = limits.get(key)
        if count is None:
            check.fail(f"no {key} count in {signoff}")
        elif count != 0:
            check.fail(f"{count} {key} violations at all corners")

    results = work / "results" / PLATFORM / design / VARIANT
    ports_unbudgeted = port_budget(check, results / "6_final.v", results / "6_final.sdc", module)

    elapsed = run_time(check, logs)

    def show(value, fmt):
        return "missing" if value is None else format(value, fmt)

    print(f"layout {design}")
    print(f"  cells            {show(cells, ',')} (macros {show(macros, ',')})")
    print(f"  area             {show(area, ',.0f')} um^2")
    print(f"  utilization      {show(None if util is None else util * 100, '.1f')} %")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            print(f"  {kind:5} slack {corner}   {show(slack.get((corner, kind)), '.1f')} ps")
    print(f"  router DRC       {show(drc, 'd')}")
    print(f"  limit violations {show(sum(limits.values()) if limits else None, 'd')}")
    print(f"  ports without min and max delay {show(ports_unbudgeted, 'd')}")
    print(f"  run time         {elapsed / 60:.1f} min")
    if check.failures:
        print(f"layout {design}: {len(check.failures)} failures")
        return 1
    print(f"layout {design}: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
