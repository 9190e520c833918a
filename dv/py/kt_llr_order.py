#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np
from py3gpp.nrSymbolModulate import nrSymbolModulate

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import kt_float  # noqa: E402


def check_modulation(modulation, symbols, rng):
    """Map random bits with py3gpp and demap the noiseless symbols. Returns the count of wrong signs."""
    bits_per_symbol = kt_float.MODULATION_BITS[modulation]
    bits = rng.integers(0, 2, size=symbols * bits_per_symbol)
    # py3gpp forms 1 - 2b, which wraps for unsigned bits, so the bits go in as int64
    mapped = nrSymbolModulate(bits.astype(np.int64), modulation)
    llr = kt_float.llr_maxlog(mapped, 1.0, 1.0, modulation).reshape(-1)
    expected = np.where(bits == 0, 1, -1)
    return int(np.sum(np.sign(llr) != expected)), bits.size


def main():
    parser = argparse.ArgumentParser(description="Check the float demapper's LLR bit order and sign against py3gpp's NR symbol modulation")
    parser.add_argument("--symbols", type=int, default=4096, help="symbols per modulation")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    ok = True
    for modulation in kt_float.MODULATION_BITS:
        wrong, total = check_modulation(modulation, args.symbols, rng)
        print(f"{modulation:7s} {wrong} of {total} LLR signs wrong {'PASS' if not wrong else 'FAIL'}")
        ok &= wrong == 0
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
