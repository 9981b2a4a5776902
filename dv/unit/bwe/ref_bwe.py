"""Stimulus and expected beats for the beam-weighting engine testbench."""

import argparse
import os

import numpy as np

import front_model

DP_W = 20
WGT_M_W = 14
WGT_EXP_W = 4
SHIFT = 17
WORDS = 128
MACS = 32

CASES = {
    # full load at both corners of the product rule, with mode changes
    "full": [
        (16, 6, 4, 4, 3), (2, 7, 8, 1, 3), (16, 4, 4, 4, 4), (2, 4, 8, 1, 4),
        (16, 5, 4, 4, 2), (2, 5, 8, 1, 2),
    ],
    # odd element counts, every beam count of the list
    "odd": [
        (3, 5, 1, None, 2), (5, 4, 4, None, 3), (2, 6, 5, None, 2), (3, 4, 8, None, 2),
        (5, 6, 5, None, 2), (2, 4, 1, None, 3), (5, 5, 8, None, 2), (3, 7, 4, None, 2),
        (5, 7, 1, None, 2), (2, 7, 4, None, 2), (3, 6, 5, None, 2), (5, 4, 8, None, 2),
    ],
    # soft reset in the middle of a frame, then traffic again
    "clear": [
        (4, 5, 8, 2, 2), ("clear", 9), (4, 5, 8, 2, 2), (5, 4, 5, None, 2), ("clear", 3),
        (5, 4, 5, None, 2), (16, 4, 4, 4, 2),
    ],
    # hard reset in the middle of a frame, then traffic again; the unreset
    # stage registers still hold the cut frame's last word, so a stage valid
    # that leaves reset high would replay it
    "reset": [
        (4, 5, 8, 2, 2), ("reset", 9), (4, 5, 8, 2, 2), (16, 4, 4, 4, 2),
    ],
    # real weight store: flags follow commits, frames of three words or more
    "store": [
        (16, 4, 4, 4, 4), (2, 6, 8, 1, 4), (5, 5, 5, None, 3), (3, 4, 4, None, 3),
        (8, 4, 8, None, 3),
    ],
    # a backlog of a heavy mode, then light modes whose words each finish
    # several pairs, so the output ring fills faster than it drains
    "burst": [
        (4, 7, 8, 2, 2), (2, 4, 2, 1, 6), (4, 7, 8, 2, 2), (2, 5, 4, 1, 4), (8, 6, 8, 4, 2),
        (3, 4, 2, 1, 6),
    ],
    # one beam at full rate, where a word spans about two bins
    "rate_n11_k64": [(11, 6, 1, None, 17)],
    "rate_n11_k128": [(11, 7, 1, None, 9)],
    "rate_n13": [(13, 7, 1, None, 4)],
    "rate_n14": [(14, 7, 1, None, 4)],
    "rate_n15": [(15, 7, 1, None, 3)],
    # the worst mode change for the input queue: the new mode's frames come
    # 192 clocks late and back to back, and its words fill every clock
    "change_burst": [
        (2, 4, 1, None, 1), (16, 5, 8, None, 3, 0), (16, 5, 7, None, 5, 192),
    ],
    # the worst pair of the front model, run until the new mode is on time
    "change_burst_worst": [
        (2, 4, 1, None, 1), (16, 5, 8, None, 3, 0), (16, 5, 5, None, 15, 192),
    ],
    # the worst chain that the front model's search finds, with every frame sent
    # when the frame-level front-end times put it on the corner turn's output
    "change_chain_worst": [(16, 7, 2, None, 24), (4, 5, 8, None, 40), (4, 5, 4, None, 60)],
    # extreme weights and samples at every EXP: the largest sum of 16
    # products, the cancelling ones and the odd segment spans
    "exp": [
        (16, 7, 2, None, 4), (5, 4, 8, None, 3), (2, 6, 8, None, 3), (16, 6, 4, None, 3),
    ],
    # wide arrays
    "wide": [
        (8, 6, 1, None, 2), (16, 4, 5, None, 2), (8, 5, 4, None, 2), (16, 5, 8, None, 2),
        (8, 4, 5, None, 3), (16, 7, 1, None, 2), (8, 4, 8, None, 2), (16, 4, 4, None, 2),
        (8, 7, 4, None, 2), (16, 5, 5, None, 2),
    ],
}


CHAINS = ("change_chain_worst",)
EXTREMES = ("exp",)
MANT_LOW, MANT_HIGH = -(1 << (WGT_M_W - 1)), (1 << (WGT_M_W - 1)) - 1
X_LOW, X_HIGH = -(1 << (DP_W - 1)), (1 << (DP_W - 1)) - 1


def smallest_period(n_elem, m_beams):
    slots = (n_elem + 3) // 4
    return max(slots, -(-2 * n_elem * m_beams // 32))


def walk_pos(k, half):
    return 2 * (k % half) + k // half


def rnd_sat(value):
    value = (value + (1 << (SHIFT - 1))) >> SHIFT
    low, high = -(1 << (DP_W - 1)), (1 << (DP_W - 1)) - 1
    return np.clip(value, low, high)


def hex_of(value, width):
    return format(int(value) & ((1 << width) - 1), f"0{(width + 3) // 4}x")


def weight_word(re, im, exp):
    mask = (1 << WGT_M_W) - 1
    return format((int(exp) << (2 * WGT_M_W)) | ((int(im) & mask) << WGT_M_W) | (int(re) & mask),
                  "08x")


def normal_banks(rng):
    # Mostly EXP 0 to 3 (up to +-1/2), with a few of any EXP, so that some
    # sums saturate
    mant = rng.integers(MANT_LOW, MANT_HIGH + 1, size=(2, 4096, 2))
    exp = rng.integers(0, 4, size=(2, 4096, 1))
    wild = rng.random((2, 4096)) < 0.05
    exp[wild] = rng.integers(0, 1 << WGT_EXP_W, size=(int(wild.sum()), 1))
    return np.concatenate((mant, exp), axis=2)


def extreme_banks(rng):
    # Bank 0 keeps one mantissa and one EXP across each run of 16 words,
    # which is a whole segment at N = 16, and walks every EXP with each of
    # four mantissa corners. Bank 1 draws every field at random.
    corners = [(MANT_LOW, MANT_LOW), (MANT_HIGH, MANT_HIGH), (MANT_LOW, MANT_HIGH),
               (MANT_HIGH, MANT_LOW)]
    banks = np.zeros((2, 4096, 3), dtype=np.int64)
    for word in range(4096):
        run = word // 16
        banks[0, word] = (*corners[(run // 16) % 4], run % 16)
    banks[1, :, :2] = rng.choice([MANT_LOW, MANT_HIGH], size=(4096, 2))
    banks[1, :, 2] = rng.integers(0, 1 << WGT_EXP_W, size=4096)
    return banks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--store", action="store_true",
                        help="beam flags follow the weight store rules")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # BANKS
    extreme = args.case in EXTREMES
    banks = extreme_banks(rng) if extreme else normal_banks(rng)
    for bank in range(2):
        with open(os.path.join(args.out, f"bank{bank}.hex"), "w") as handle:
            for re, im, exp in banks[bank]:
                handle.write(weight_word(re, im, exp) + "\n")

    stim = []
    flags = []
    expect = []
    prev_gen = None
    seg_ends = []
    # weight store state: commits marked before a frame flip at its edge
    store_gen, store_valid, store_ready = 0, 0, 0
    pending_mask = int(rng.integers(0, 256))
    first_mask = pending_mask if args.store else 0
    gen = 1
    index = -1
    chain_starts = []
    extreme_frames = 0
    if args.case in CHAINS:
        segments = [((n, k, m, smallest_period(n, m)), frames) for n, k, m, _, frames in CASES[args.case]]
        chain_starts = [start for start, _ in front_model.schedule_of(segments)]
    for entry in CASES[args.case]:
        if entry[0] in ("clear", "reset"):
            # a partial frame of the mode in use, cut by a soft or hard reset
            stim.append(f"W {len(expect)}")
            stim.append("P")
            lanes_used = [4 * c + lane < n_elem for c in range(slots) for lane in range(4)]
            for beat in range(entry[1]):
                p, c = divmod(beat, slots)
                lane_en = sum(1 << lane for lane in range(4) if lanes_used[4 * c + lane])
                values = " ".join(hex_of(v, DP_W) for v in rng.integers(-(1 << 18), 1 << 18, 16))
                stim.append(f"B 0 {int(beat == 0)} {gen} 0 0 {p} {c} {int(c == slots - 1)} "
                            f"{lane_en} {values}")
            flags.append(f"{int(rng.integers(0, 256)):02x} {int(rng.integers(0, 256)):02x} 0 "
                         f"{int(prev_gen != gen)} 00")
            if entry[0] == "clear":
                prev_gen = gen
                stim.append(f"C {len(flags)}")
            else:
                # a hard reset forgets the generation, so the next frame is a mode change
                prev_gen = None
                stim.append(f"R {len(flags)}")
            continue
        n_elem, k_log2, m_beams, period, frames = entry[:5]
        late = entry[5] if len(entry) > 5 else None
        index += 1
        if args.case != "clear":
            gen = index % 2
        elif index > 0 and (n_elem, k_log2, m_beams) != last_mode:
            gen = 1 - gen
        last_mode = (n_elem, k_log2, m_beams)
        if period is None:
            period = smallest_period(n_elem, m_beams)
        bins = 1 << k_log2
        half = bins // 2
        slots = (n_elem + 3) // 4
        assert bins * n_elem * m_beams <= 4096 and 2 * n_elem * m_beams <= 32 * period
        wait = len(expect) if index < 2 else seg_ends[index - 2]
        if index == 0 or args.case != "clear" or gen != prev_gen:
            stim.append(f"M {gen} {n_elem} {k_log2} {m_beams} {wait}")
        for frame in range(frames):
            # X[n][k] with a per-frame scale so that some sums saturate
            scale = int(rng.choice([16, 18, 19]))
            x = rng.integers(-(1 << scale), 1 << scale, size=(n_elem, bins, 2))
            x = np.clip(x, X_LOW, X_HIGH)
            gen_mask = int(rng.integers(0, 256))
            valid_mask = int(rng.integers(0, 256)) | int(rng.integers(0, 256))
            if extreme:
                # Samples sit at the bottom of their range in the first
                # frame, at the top in the second and at either after that.
                # The first two frames read bank 0 for every beam.
                corner = (X_LOW, X_HIGH, None)[min(extreme_frames, 2)]
                if corner is None:
                    x = rng.choice([X_LOW, X_HIGH], size=(n_elem, bins, 2))
                else:
                    x = np.full((n_elem, bins, 2), corner)
                if extreme_frames < 2:
                    gen_mask = 0
                valid_mask = 0xff
                extreme_frames += 1
            commit = int(rng.integers(0, 2))
            rot = int(rng.integers(0, 2))
            change = int(prev_gen is None or prev_gen != gen)
            prev_gen = gen
            next_mask = 0
            if args.store:
                store_ready |= pending_mask
                flip = store_ready if commit else 0
                store_gen ^= flip
                store_valid = flip if change else store_valid | flip
                store_ready &= ~flip
                gen_mask, valid_mask = store_gen, store_valid
                pending_mask = int(rng.integers(0, 256)) & int(rng.integers(0, 256))
                next_mask = pending_mask
            flags.append(f"{gen_mask:02x} {valid_mask:02x} {commit} {change} {next_mask:02x}")

            # beat timing: paced, burst or random inside the frame period
            style = rng.integers(0, 3)
            idle_total = half * (period - slots)
            if late is not None:
                # corner-turn bursts, frame j ready at j T - late and sent
                # once the one before has gone
                length = half * slots
                if frame == 0:
                    starts = [0]
                    for later in range(1, frames):
                        starts.append(max(later * half * period - late, starts[-1] + length))
                    starts.append(starts[-1] + length)
                style = 1
                idle_total = starts[frame + 1] - starts[frame] - length
            if chain_starts:
                length = half * slots
                start = chain_starts.pop(0)
                style = 1
                idle_total = (chain_starts[0] if chain_starts else start + length) - start - length
            if style == 0:
                idles = [period - slots if (p > 0 and c == 0) else 0
                         for p in range(half) for c in range(slots)]
            elif style == 1:
                idles = [0] * (half * slots)
            else:
                cuts = np.sort(rng.integers(0, idle_total + 1, size=half * slots))
                idles = list(np.diff(np.concatenate(([0], cuts))))
            slack = idle_total - sum(idles)
            for p in range(half):
                for c in range(slots):
                    lanes = [4 * c + lane < n_elem for lane in range(4)]
                    lane_en = sum(1 << lane for lane in range(4) if lanes[lane])
                    values = []
                    for lane in range(4):
                        for k in (p, p + half):
                            if lanes[lane]:
                                re, im = x[4 * c + lane, k]
                            else:
                                re, im = 0, 0
                            values += [hex_of(re, DP_W), hex_of(im, DP_W)]
                    sof = int(p == 0 and c == 0)
                    last = int(c == slots - 1)
                    idle = int(idles[p * slots + c])
                    stim.append(f"B {idle} {sof} {gen} {commit} {rot} {p} {c} {last} {lane_en} "
                                + " ".join(values))
            if slack > 0:
                stim.append(f"I {slack}")

            # reference
            z = np.zeros((8, bins, 2), dtype=np.int64)
            for b in range(m_beams):
                if not (valid_mask >> b) & 1:
                    continue
                bank = (gen_mask >> b) & 1
                for k in range(bins):
                    q = walk_pos(k, half)
                    acc_re = 0
                    acc_im = 0
                    for n in range(n_elem):
                        wr, wi, exp = (int(v) for v in banks[bank][(q * m_beams + b) * n_elem + n])
                        xr, xi = (int(v) for v in x[n, k])
                        acc_re += (wr * xr + wi * xi) << exp
                        acc_im += (wr * xi - wi * xr) << exp
                    z[b, k] = rnd_sat(np.array([acc_re, acc_im]))
            for p in range(half):
                values = []
                for b in range(8):
                    for k in (p, p + half):
                        values += [hex_of(z[b, k, 0], DP_W), hex_of(z[b, k, 1], DP_W)]
                expect.append(f"{int(p == 0)} {gen} {commit} {rot} {p} {int(p == half - 1)} "
                              + " ".join(values))
        seg_ends.append(len(expect))
    stim.append("E")

    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(args.out, "first_mask.txt"), "w") as handle:
        handle.write(f"{first_mask:02x}\n")
    with open(os.path.join(args.out, "flags.txt"), "w") as handle:
        handle.write("\n".join(flags) + "\n")
    with open(os.path.join(args.out, "expect.txt"), "w") as handle:
        handle.write(f"{len(expect)}\n" + "\n".join(expect) + "\n")


if __name__ == "__main__":
    main()
