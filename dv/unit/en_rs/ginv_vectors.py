#!/usr/bin/env python3
"""Write the GF(2^8) inverse table (polynomial 0x11D) for the en_rs_ginv testbench, zero for zero."""
import argparse

import galois


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    galois.GF(2, compile="python-calculate")
    field = galois.GF(2**8, irreducible_poly=0x11D)
    with open(options.out, "w") as handle:
        handle.write("00\n")
        for a in range(1, 256):
            inverse = field(a) ** -1
            assert int(inverse * field(a)) == 1
            handle.write(f"{int(inverse):02x}\n")


if __name__ == "__main__":
    main()
