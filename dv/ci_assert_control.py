#!/usr/bin/env python3
# =============================================================================
# ci_assert_control.py : read assertion control once in a verilated model
# =============================================================================

import argparse
import pathlib
import re
import sys

# The simulator's model asks the run-time library whether assertions are on
# and failing before every group of assertions in every clock, by a call that
# the compiler cannot inline. No testbench or checker changes assertion
# control, so each query is answered once, when the model first reaches it.
# The command line (+verilator+noassert) is read before that, so it still
# holds.
QUERY = re.compile(r"vlSymsp->_vm_contextp__->assertCtlGet\((VerilatedAssertCtlQuery::\w+, \d+, \d+)\)")
CACHED = r"([&]{ static const uint32_t answer = vlSymsp->_vm_contextp__->assertCtlGet(\1); return answer; }())"

# Calls that change assertion control, from $asserton, $assertoff,
# $assertkill or $assertcontrol. A model with any of them is left as it is.
CONTROL = re.compile(r"->assert(Ctl|OnSet|OnClear|On)\(")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="output folder of the verilated model")
    args = parser.parse_args()

    sources = sorted(pathlib.Path(args.folder).glob("*.cpp"))
    if not sources:
        print(f"no model sources in {args.folder}", file=sys.stderr)
        return 1
    texts = {path: path.read_text() for path in sources}
    changing = [path.name for path, text in texts.items() if CONTROL.search(text)]
    if changing:
        print(f"assertion control changes in {', '.join(changing)}, queries left in every clock")
        return 0

    count = 0
    for path, text in texts.items():
        new, found = QUERY.subn(CACHED, text)
        if found:
            path.write_text(new)
            count += found
    print(f"{count} assertion-control queries read once")
    return 0


if __name__ == "__main__":
    sys.exit(main())
