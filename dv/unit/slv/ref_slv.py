#!/usr/bin/env python3
"""Training stimulus, steering vectors, float64 weights and model scan results for the solver testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import sgr  # noqa: E402
import slv  # noqa: E402

DP_W = 20
FULL = (1 << (DP_W - 1)) - 1
STG_FRAC = 16
STG_TOP = (1 << 17) - 1


def weight_word(value):
    """The 32-bit weight word of a model weight, given as a word or as (re, im, exp)."""
    if isinstance(value, int):
        return value & 0xFFFFFFFF
    re, im, exp = value
    return (exp << 28) | ((im & 0x3FFF) << 14) | (re & 0x3FFF)


class Script:
    def __init__(self, out, seed, n, klog, lam=0xFF00):
        self.rng = np.random.default_rng(seed)
        self.out = out
        self.n, self.k = n, 1 << klog
        self.lam = lam
        self.state = sgr.TrainState(n, self.k)
        self.stim = open(os.path.join(out, "stim.txt"), "w")
        self.stim.write(f"M {n} {klog}\nL {lam:x}\n")

    def close(self):
        self.stim.close()

    # TRAINING
    def frame(self, rows):
        self.stim.write(f"F {len(rows)}\n")
        for k in sorted(rows):
            x = rows[k]
            self.state.train_row(k, x, self.lam)
            parts = " ".join(f"{re & 0xFFFFF:x} {im & 0xFFFFF:x}" for re, im in x)
            self.stim.write(f"B {k} {parts}\n")

    def scene(self, frames, bins, jammers, noise=2.0 ** 9):
        """Noise plus plane-wave interferers, one snapshot per bin and frame."""
        n = self.n
        for _ in range(frames):
            rows = {}
            for k in bins:
                x = noise * (self.rng.standard_normal(n) + 1j * self.rng.standard_normal(n))
                for power, angle in jammers:
                    steer = np.exp(-1j * np.pi * np.sin(np.radians(angle)) * np.arange(n))
                    phase = np.exp(2j * np.pi * self.rng.random())
                    x = x + power * phase * steer
                values = np.clip(np.round(np.stack([x.real, x.imag], axis=1)), -FULL - 1, FULL)
                rows[k] = [(int(re), int(im)) for re, im in values.astype(np.int64)]
            self.frame(rows)

    # REFRESH
    def steering(self, beam_angles):
        """a[b][k][n] as 18-bit parts, LSB 2^-16."""
        n, k_count = self.n, self.k
        a = {}
        for beam, angle in beam_angles.items():
            tau = 0.5 * np.sin(np.radians(angle)) * np.arange(n)
            for k in range(k_count):
                k_s = k if k < k_count // 2 else k - k_count
                phase = np.exp(-2j * np.pi * (0.1 + k_s / k_count) * tau)
                re = np.clip(np.round(phase.real * (1 << STG_FRAC)), -STG_TOP - 1, STG_TOP)
                im = np.clip(np.round(phase.imag * (1 << STG_FRAC)), -STG_TOP - 1, STG_TOP)
                a[beam, k] = [(int(r), int(i)) for r, i in zip(re, im)]
        return a

    def loaded_weights(self, k, a, eps, floor):
        """w = R^-1 a / (a^H R^-1 a) for R = conj(U^H D U) + s_k I, in float64."""
        n = self.n
        st = self.state
        d = np.array([float(v) for v in st.d[k]])
        u = np.eye(n, dtype=complex)
        for j in range(n):
            for i in range(j + 1, n):
                re, im = st.u[k][j][i]
                u[j, i] = complex(re, im) / (1 << sgr.SGR_U_FRAC)
        stored = u.conj().T @ np.diag(d) @ u
        load = max(eps / 65536.0 * st.t[k] / n, floor * 2.0 ** -st.e[k])
        r = stored.conj() + load * np.eye(n)
        a_vec = np.array([complex(re, im) for re, im in a]) / (1 << STG_FRAC)
        ra = np.linalg.solve(r, a_vec)
        return ra / np.vdot(a_vec, ra)

    def refresh(self, beams, eps, floor, angles, abort_at=0, exact=False):
        mask = sum(1 << b for b in beams)
        a = self.steering({b: angles[b] for b in beams})
        if exact and not abort_at:
            steering = {b: [a[b, k] for k in range(self.k)] for b in beams}
            result = slv.refresh_weights(self.state, steering, eps, floor)
            for beam in beams:
                for k, w in enumerate(result[beam]):
                    parts = " ".join(f"{weight_word(value):x}" for value in w)
                    self.stim.write(f"X {beam} {k} {parts}\n")
        self.stim.write(f"R {mask:x} {eps:x} {floor:x} {abort_at}\n")
        for (beam, k), values in sorted(a.items()):
            parts = " ".join(f"{re & 0x3FFFF:x} {im & 0x3FFFF:x}" for re, im in values)
            self.stim.write(f"A {beam} {k} {parts}\n")
            if abort_at:
                continue
            w = self.loaded_weights(k, values, eps, floor)
            parts = " ".join(f"{v.real:.12e} {v.imag:.12e}" for v in w)
            self.stim.write(f"E {beam} {k} {parts}\n")


    # SCAN
    def scan(self, last_dir, eps, floor):
        """Start a scan of last_dir + 1 directions; every result comes from the model's forward solve."""
        dirs = last_dir + 1
        angles = {d: -90.0 + 180.0 * d / dirs for d in range(dirs)}
        a = self.steering(angles)
        for (d, k), values in sorted(a.items()):
            parts = " ".join(f"{re & 0x3FFFF:x} {im & 0x3FFFF:x}" for re, im in values)
            self.stim.write(f"D {d} {k} {parts}\n")
        for k in range(self.k):
            copy = slv.load(self.state, k, eps, floor)
            for d in range(dirs):
                _, s = slv.forward(copy, a[d, k])
                r = sgr.pf_rcp(s) if s[0] else sgr.ZERO
                zero = int(s[0] == 0)
                self.stim.write(f"P {d} {k} {zero} {self.state.e[k]} {r[0]:x} {r[1]}\n")
        self.stim.write(f"C {last_dir} {eps:x} {floor:x}\n")

    def scan_end(self, complete=True):
        self.stim.write(f"Y {int(complete)}\n")

    def wait(self, clocks):
        self.stim.write(f"T {clocks}\n")

    def wait_direction(self, direction):
        self.stim.write(f"W {direction}\n")

    def stop(self):
        self.stim.write("S\n")

    def stop_running(self):
        """Stop the scan and go on at once, while the stopped group drains."""
        self.stim.write("K\n")

    def abort(self):
        self.stim.write("A\n")

    def hold(self, clocks, wait=False):
        self.stim.write(f"H {clocks}\n")
        if wait:
            self.stim.write("Q\n")


SCANS = {
    # name: (n, klog, frames, jammers, last_dir)
    "scan_n16": (16, 6, 20, [(2.0 ** 15, -30.0), (2.0 ** 14, 50.0)], 255),
    "scan_n4": (4, 4, 6, [(2.0 ** 14, 40.0)], 180),
    "scan_n5": (5, 5, 4, [(2.0 ** 13, 20.0)], 19),
}


def scan_case(args, angles):
    """Scans on a trained state that stays fixed, so every result has a model value."""
    eps, floor = 0x0010, 0x0001
    if args.case in SCANS:
        n, klog, frames, jammers, last_dir = SCANS[args.case]
        script = Script(args.out, args.seed, n, klog)
        script.scene(frames, range(script.k), jammers)
        script.scan(last_dir, eps, floor)
        script.scan_end()
    elif args.case == "scan_refresh":
        # refreshes that arrive while a group loads, while it runs and near a group's end
        script = Script(args.out, args.seed, 8, 5)
        script.scene(6, range(script.k), [(2.0 ** 14, 10.0), (2.0 ** 13, -40.0)])
        script.scan(23, eps, floor)
        script.wait(600)
        script.refresh([0, 2], eps, floor, angles, exact=True)
        script.scan_end()
        script.scan(23, eps, floor)
        script.wait(2600)
        script.refresh([1, 3, 5], eps, floor, angles, exact=True)
        script.wait(1500)
        script.refresh([0], eps, floor, angles, exact=True)
        script.scan_end()
        script.scan(23, eps, floor)
        script.wait(3700)
        script.refresh([4], eps, floor, angles, exact=True)
        script.scan_end()
    elif args.case == "scan_late_refresh":
        # a refresh taken past direction 128, so the group resumes in the upper half
        script = Script(args.out, args.seed, 4, 4)
        script.scene(6, range(script.k), [(2.0 ** 14, -35.0)])
        script.scan(220, eps, floor)
        script.wait_direction(170)
        script.refresh([2], eps, floor, angles, exact=True)
        script.scan_end()
    elif args.case == "scan_hold":
        # a hold while idle, a hold asked for during a group with a refresh behind it
        script = Script(args.out, args.seed, 4, 5)
        script.scene(4, range(script.k), [(2.0 ** 14, -20.0)])
        script.hold(40, wait=True)
        script.scan(39, eps, floor)
        script.wait(600)
        script.hold(300)
        script.stim.write("G\n")
        script.wait(20)
        script.refresh([0, 1], eps, floor, angles, exact=True)
        script.stim.write("Q\n")
        script.wait(400)
        script.hold(100, wait=True)
        script.scan_end()
    elif args.case == "scan_stop_refresh":
        # a refresh asked for while a stopped scan group drains, then a full scan
        script = Script(args.out, args.seed, 6, 4)
        script.scene(5, range(script.k), [(2.0 ** 14, -25.0)])
        script.scan(59, eps, floor)
        script.wait(1500)
        script.stop_running()
        script.refresh([1, 3], eps, floor, angles, exact=True)
        script.scan_end(complete=False)
        script.scan(59, eps, floor)
        script.wait(900)
        script.stop_running()
        script.wait(2)
        script.refresh([0], eps, floor, angles, exact=True)
        script.scan_end(complete=False)
        script.scan(19, eps, floor)
        script.scan_end()
    else:
        # a stop and an abort in the middle of scans, then a full scan and a refresh
        script = Script(args.out, args.seed, 6, 4)
        script.scene(5, range(script.k), [(2.0 ** 14, 35.0)])
        script.scan(59, eps, floor)
        script.wait(1500)
        script.stop()
        script.scan_end(complete=False)
        script.scan(59, eps, floor)
        script.wait(1200)
        script.abort()
        script.scan_end(complete=False)
        script.scan(59, eps, floor)
        script.scan_end()
        script.refresh([2], eps, floor, angles, exact=True)
    script.close()


CASES = {
    # name: (n, klog, frames, jammers, beams, eps, floor)
    "n4": (4, 4, 6, [(2.0 ** 14, 40.0)], [0, 1], 0x0010, 0x0001),
    "n16": (16, 6, 20, [(2.0 ** 15, -30.0), (2.0 ** 14, 50.0)], [0, 1, 2, 3], 0x0010, 0x0001),
    "n5": (5, 5, 4, [(2.0 ** 13, 20.0)], [1, 4, 6], 0x0100, 0x0100),
    "n16_k16": (16, 4, 20, [(2.0 ** 15, 15.0)], [1, 4, 6], 0x0010, 0x0001),
    "n2_k16": (2, 4, 6, [(2.0 ** 14, 40.0)], [0], 0x0010, 0x0001),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True,
                        choices=sorted(CASES) + sorted(SCANS) + ["abort", "zero", "hold_refresh",
                                                                 "scan_refresh", "scan_hold",
                                                                 "scan_stop", "scan_stop_refresh",
                                                                 "scan_late_refresh"])
    parser.add_argument("--exact", action="store_true", help="also expect the bit-exact model's weights")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    angles = {b: -60.0 + 17.0 * b for b in range(8)}
    if args.case.startswith("scan"):
        scan_case(args, angles)
        return
    if args.case == "abort":
        script = Script(args.out, args.seed, 8, 5)
        script.scene(3, range(script.k), [(2.0 ** 14, 10.0)])
        script.refresh([0, 2], 0x0010, 0x0001, angles, abort_at=900)
        script.refresh([0, 2], 0x0010, 0x0001, angles)
    elif args.case == "hold_refresh":
        # a refresh that waits behind a dump hold takes the array when it ends
        script = Script(args.out, args.seed, 4, 4)
        script.scene(4, range(script.k), [(2.0 ** 14, 25.0)])
        script.hold(300)
        script.stim.write("G\n")
        script.wait(20)
        script.refresh([0, 1], 0x0010, 0x0001, angles, exact=True)
        script.stim.write("Q\n")
    elif args.case == "zero":
        # bins that never trained and bins with fewer rows than N
        script = Script(args.out, args.seed, 6, 4)
        script.scene(2, [1, 5, 9], [(2.0 ** 12, 0.0)])
        script.scene(30, [3, 4], [(2.0 ** 14, 30.0)])
        script.refresh([0, 3], 0x0010, 0x0001, angles, exact=args.exact)
    else:
        n, klog, frames, jammers, beams, eps, floor = CASES[args.case]
        script = Script(args.out, args.seed, n, klog)
        script.scene(frames, range(script.k), jammers)
        script.refresh(beams, eps, floor, angles, exact=args.exact)
    script.close()


if __name__ == "__main__":
    main()
