#!/usr/bin/env python3
"""Write the py3gpp polar tables for the ROM table test. Usage: table_refs.py OUT_DIR"""

import os
import sys

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    sequence = np.asarray(frozen_pos_table, dtype=int)
    rank = np.zeros(1024, dtype=int)
    rank[sequence] = np.arange(1024)
    pattern = np.asarray(subblock_interleaving(np.arange(32)), dtype=int)
    inverse = np.zeros(32, dtype=int)
    inverse[pattern] = np.arange(32)
    interleaver = np.asarray(polar_precode_interleave(164), dtype=int)
    values = list(sequence) + list(rank) + list(pattern) + list(inverse) + list(interleaver)
    # Write atomically, as parallel tests read the same file
    path = os.path.join(out_dir, "tables.hex")
    with open(path + ".tmp", "w") as f:
        for v in values:
            f.write("{:03x}\n".format(int(v)))
    os.replace(path + ".tmp", path)
    print("table_refs: {} entries from py3gpp".format(len(values)))


if __name__ == "__main__":
    main()
