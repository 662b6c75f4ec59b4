"""Fails unless a module elaborated alone with a row's parameters has the same
text as the module of the instance that the row names, both written by
gatesyn elab --keep-hier.

usage: pnr_params.py TOP_ELAB TOP INSTANCE_PATH UNIT_ELAB MODULE
"""

import re
import sys


def modules(path):
    text = open(path).read()
    found = {}
    for m in re.finditer(r"^module\s+(\S+?)\s*\((.*?)^endmodule", text, re.M | re.S):
        found[m.group(1)] = m.group(2)
    return found


def main():
    if len(sys.argv) != 6:
        print(__doc__)
        return 2
    top_elab, top, path, unit_elab, module = sys.argv[1:]
    design = modules(top_elab)
    here = top
    names = [n for n in path.split(".") if n]
    while names:
        body = design.get(here)
        if body is None:
            print(f"FAIL: no module {here} in {top_elab}")
            return 1
        # an instance inside a generate block is written with its whole name
        for count in range(len(names), 0, -1):
            name = ".".join(names[:count])
            inst = re.escape(name) if count == 1 else re.escape("\\" + name) + r"\s"
            m = re.search(r"^\s*(\S+)\s+" + inst + r"\s*\(", body, re.M)
            if m:
                here = m.group(1)
                names = names[count:]
                break
        else:
            print(f"FAIL: no instance {path} in {top}")
            return 1
    unit = modules(unit_elab).get(module)
    if unit is None:
        print(f"FAIL: no module {module} in {unit_elab}")
        return 1
    if design.get(here) != unit:
        print(f"FAIL: {module} with the row's parameters differs from {here} at {path} of {top}")
        return 1
    print(f"parameters of {module}: as at {path} of {top} ({here})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
