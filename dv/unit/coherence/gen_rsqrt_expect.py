#!/usr/bin/env python3
"""Write isqrt(2^62 // m) for every m in [2^14, 2^16) as hex, one per line."""

import math
import sys


def main():
    path = sys.argv[1]
    with open(path, "w", encoding="ascii") as handle:
        for m in range(1 << 14, 1 << 16):
            handle.write(f"{math.isqrt((1 << 62) // m):07x}\n")
    print(f"wrote {path}: {(1 << 16) - (1 << 14)} expected values")


if __name__ == "__main__":
    main()
