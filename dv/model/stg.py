import math

import numpy as np

# PACKAGE CONSTANTS
DELAY_W = 24
DELAY_FRAC = 16
FCFS_W = 32
FCFS_FRAC = 24
STG_W = 18
STG_FRAC = 16

PHASE_W = 40  # F tau, LSB 2^-40 turn
THETA_W = 24
INDEX_W = 9
FRAC_W = 13
TABLE_FRAC = 18


# QUARTER-WAVE TABLE
def sine_table():
    """S[j] = round(2^18 sin(pi j / 1024)) for j = 0 .. 512."""
    return [int(math.floor((1 << TABLE_FRAC) * math.sin(math.pi * j / 1024) + 0.5)) for j in range(513)]


SINE = sine_table()
STEP = [SINE[j + 1] - SINE[j] for j in range(512)]


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def signed_bin(k, k_log2):
    half = 1 << (k_log2 - 1)
    return k - (1 << k_log2) if k >= half else k


# ONE VALUE
def phase(fc, tau, k, k_log2):
    """theta, the phase of exp(-j 2 pi f_k tau) in 2^-24 turn, rounded half up."""
    freq = fc + (signed_bin(k, k_log2) << (FCFS_FRAC - k_log2))
    turns = (freq * tau) & ((1 << PHASE_W) - 1)
    return ((turns + (1 << 15)) >> 16) & ((1 << THETA_W) - 1)


def value_of_theta(theta):
    quadrant = theta >> 22
    index = (theta >> FRAC_W) & ((1 << INDEX_W) - 1)
    frac = theta & ((1 << FRAC_W) - 1)
    vs = (SINE[index] << FRAC_W) + STEP[index] * frac
    vc = (SINE[511 - index] << FRAC_W) + STEP[511 - index] * ((1 << FRAC_W) - frac)
    ms = rnd(vs, 15)
    mc = rnd(vc, 15)
    return [(mc, -ms), (-ms, -mc), (-mc, ms), (ms, mc)][quadrant]


def value(fc, tau, k, k_log2):
    """a_n(f_k) as (re, im) with LSB 2^-16; fc LSB 2^-24 and tau LSB 2^-16, both signed integers."""
    return value_of_theta(phase(fc, tau, k, k_log2))


def request(fc, delays, elem, local_bin, k_log2):
    """Answer to one steering request: chain 0 gets bin 2b and chain 1 bin 2b + 1."""
    bins = 1 << k_log2
    return [value(fc, delays[elem], (2 * local_bin + chain) % bins, k_log2) for chain in range(2)]


def steering_table(delays, fc, bins):
    """Steering values of a delay row for every natural bin, a list (K) of lists (N) of (re, im)."""
    k_log2 = bins.bit_length() - 1
    return [[value(fc, tau, k, k_log2) for tau in delays] for k in range(bins)]


# VECTOR FORM
def values_of_theta(theta):
    """value_of_theta over an int64 array."""
    sine = np.array(SINE, dtype=np.int64)
    step = np.array(STEP, dtype=np.int64)
    quadrant = theta >> 22
    index = (theta >> FRAC_W) & ((1 << INDEX_W) - 1)
    frac = theta & ((1 << FRAC_W) - 1)
    ms = (sine[index] * (1 << FRAC_W) + step[index] * frac + (1 << 14)) >> 15
    mc = (sine[511 - index] * (1 << FRAC_W) + step[511 - index] * ((1 << FRAC_W) - frac) + (1 << 14)) >> 15
    re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [mc, -ms, -mc], ms)
    im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [-ms, -mc, ms], mc)
    return np.stack([re, im], axis=-1)
