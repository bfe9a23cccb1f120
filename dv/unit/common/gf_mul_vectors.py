#!/usr/bin/env python3
"""Write the full GF(2^8) product table (polynomial 0x11D) for the en_gf_mul testbench."""
import argparse

import galois
import numpy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    galois.GF(2, compile="python-calculate")
    field = galois.GF(2**8, irreducible_poly=0x11D)
    values = numpy.arange(256)
    table = field(values)[:, None] * field(values)[None, :]
    with open(options.out, "w") as handle:
        for a in range(256):
            for b in range(256):
                handle.write(f"{int(table[a, b]):02x}\n")


if __name__ == "__main__":
    main()
