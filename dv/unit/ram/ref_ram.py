#!/usr/bin/env python3
"""Macro census expected for the RAM shapes of tb_ram_macro."""

import argparse
import math
import os

MACRO_BITS_MIN = 4096
HALO_UM = 2.0

# Outline of each macro in um, from the ASAP7 LEF views.
REGFILES = {
    "fakeregfile_32x46": (32, 46, 6.080, 16.800),
    "fakeregfile_64x64": (64, 64, 8.360, 28.000),
    "fakeregfile_128x64": (128, 64, 8.360, 33.600),
}
SRAMS = {
    "fakeram7_128x64": (128, 64, 16.720, 21.600),
    "fakeram7_256x32": (256, 32, 8.360, 42.000),
    "fakeram7_256x256": (256, 256, 33.250, 84.000),
    "fakeram7_2048x39": (2048, 39, 20.330, 166.600),
}

# Instance, wrapper, depth and width, as instanced in tb_ram_macro.
SHAPES = [
    ("u_fft_rob", "1r1w", 128, 80),
    ("u_ctn_ring", "1r1w", 512, 40),
    ("u_afb_history", "1r1w", 256, 64),
    ("u_sfb_outq", "1r1w", 856, 256),
    ("u_sfb_bank", "1r1w", 64, 570),
    ("u_egress_buffer", "1r1w", 64, 66),
    ("u_bwe_input", "1r1w", 256, 337),
    ("u_cal_coef", "1rw", 256, 32),
    ("u_trn_samples", "1r1w", 192, 320),
    ("u_trn_energy", "1r1w", 64, 88),
    ("u_tst_d", "1r1w", 128, 74),
    ("u_tst_u", "1r1w", 640, 48),
    ("u_wst_pair", "1r1w", 128, 64),
    ("u_regfile_32", "1r1w", 32, 138),
    ("u_sram_2048", "1rw", 4096, 40),
    ("u_sram_128", "1rw", 128, 64),
    ("u_sram_256", "1rw", 256, 256),
    ("u_small_1rw", "1rw", 64, 32),
]


def tiling(depth, width, macros):
    """The macro kind of least footprint with its halo, and how many tile the shape."""
    best = None
    for name, (words, bits, x, y) in macros.items():
        count = math.ceil(depth / words) * math.ceil(width / bits)
        area = count * (x + 2 * HALO_UM) * (y + 2 * HALO_UM)
        if best is None or area < best[2]:
            best = (name, count, area)
    return best[:2]


def census():
    rows = []
    for instance, wrapper, depth, width in SHAPES:
        if depth * width < MACRO_BITS_MIN:
            continue
        name, count = tiling(depth, width, REGFILES if wrapper == "1r1w" else SRAMS)
        rows.append((instance, name, count))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "census.txt"), "w") as handle:
        for instance, name, count in census():
            handle.write(f"{instance} {name} {count}\n")


if __name__ == "__main__":
    main()
