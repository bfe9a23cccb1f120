#!/usr/bin/env python3
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import put_case  # noqa: E402
from enmodel import gen  # noqa: E402
from enmodel.case import Case  # noqa: E402
from put_cases import CASES, basic  # noqa: E402


def perf_raw():
    # incompressible data sets the port width, and every block of it is stored raw
    case = Case("perf_raw", "16 back-to-back 1 MiB objects of random data, RS(12,4) at 16 KiB")
    basic(case, 12, 4, 2, buffers=272, bufsize=147456, size=5)
    for index in range(16):
        case.put(0, gen.gen_random(1 << 20, 16 + index))
    case.doorbell(0)
    return case


CASES["perf_raw"] = perf_raw

if __name__ == "__main__":
    sys.exit(put_case.main())
