from dataclasses import dataclass

from sgr import (PF_W_INF, SLV_V_FRAC, SLV_V_W, SPEC, WGT_BIAS, WGT_M_W, ZERO, Widths, cmul, pf_add, pf_int,
                 pf_mul, pf_narrow, pf_of, pf_sh, rcp, rnd, sat)

# SOLVER CONSTANTS
X_LOAD = 1 << SPEC.load  # loading row element, real
LOAD_WEIGHT_SHIFT = 2 * SPEC.load  # w0 = X_LOAD^2 / s_k, so g |X_LOAD|^2 = s_k
LOAD_LAMBDA = 1 << 16
EPS_FRAC = 16
Y_SHIFT = SLV_V_FRAC + 18  # v LSB and one stream LSB over the d LSB
STEER_SCALE = 4  # 2^-16 steering LSB to the 2^-18 stream LSB


@dataclass
class WorkingCopy:
    """Loaded factor of one bin: d, q and u[j][i] for i > j, in the bin's scaled units."""

    d: list
    q: list
    u: list
    load: tuple  # s_k as a PE float
    widths: Widths = SPEC


def grid(value, shift, drop):
    """value 2^-shift rounded to a word whose LSB sits drop bits above the specified one."""
    return rnd(value, shift + drop) << drop


# LOADING
def loading(trace, exp, eps, floor, elements, widths=SPEC):
    """s_k = max(eps T / N, s_floor 2^-e) as a PE float, zero the smallest."""
    man = widths.man
    rn = rcp(pf_of(elements, man), widths)
    sl = (pf_sh(pf_mul(pf_mul(pf_of(trace, man), pf_of(eps, man), man), rn, man), -EPS_FRAC)
          if trace and eps else ZERO)
    sf = pf_sh(pf_of(floor, man), -exp) if floor else ZERO
    if sl[0] == 0:
        return sf
    if sf[0] == 0:
        return sl
    return max(sl, sf, key=lambda value: (value[1], value[0]))


def sgr_row(copy, stream, weight):
    """One SGR row with no shift, exponent 0 and L = 2^16 on the working copy; weight None is absorbed."""
    wd = copy.widths
    man, drop = wd.man, wd.solve_drop
    n = len(stream)
    d_max = (1 << wd.d) - 1
    u_top = 1 << wd.copy_u
    top = wd.solve + drop
    linv = (1 << (man - 1), 1 - man)
    stream = list(stream)
    for j in range(n):
        # shift and row weight
        d = copy.d[j]
        q = rcp(pf_of(d, man), wd) if d else ZERO
        head = stream[j]
        power = head[0] * head[0] + head[1] * head[1]
        gam = rcp(weight, wd) if weight is not None else ZERO

        # diagonal
        gain = pf_int(pf_mul(gam, pf_of(power, man), man)) if gam[0] and power else 0
        d_new = min(d + gain, d_max)
        kap = pf_mul(gam, rcp(pf_of(d_new, man), wd), man) if gam[0] and d_new else ZERO

        # next row weight
        if weight is not None and power:
            if d == 0:
                weight = None
            else:
                weight = pf_add(weight, pf_mul(pf_mul(pf_of(power, man), q, man), linv, man), man)
                if weight[1] + man - 1 >= PF_W_INF:
                    weight = None

        # stream and u
        bits = max(abs(head[0]), abs(head[1])).bit_length()
        kx = (rnd(head[0] * kap[0], bits), rnd(-head[1] * kap[0], bits))
        scale = kap[1] + bits + wd.copy_u_frac
        row = copy.u[j]
        for i in range(j + 1, n):
            u = row[i]
            product = cmul(head, u)
            x = stream[i]
            x_new = (sat(x[0] - grid(product[0], wd.copy_u_frac, drop), top),
                     sat(x[1] - grid(product[1], wd.copy_u_frac, drop), top))
            stream[i] = x_new
            if kx[0] or kx[1]:
                step = cmul(kx, x_new)
                du_re = max(-u_top, min(u_top, rnd(step[0], -scale)))
                du_im = max(-u_top, min(u_top, rnd(step[1], -scale)))
                row[i] = (sat(u[0] + du_re, wd.copy_u), sat(u[1] + du_im, wd.copy_u))

        copy.d[j] = d_new
        copy.q[j] = rcp(pf_of(d_new, man), wd) if d_new else ZERO
    return stream


def load(state, k, eps, floor, widths=None):
    """Working copy of bin k with the N loading rows applied, row N-1 first."""
    wd = state.widths if widths is None else widths
    n = state.n
    s_k = loading(state.t[k], state.e[k], eps, floor, n, wd)
    shift = state.widths.u_frac - wd.copy_u_frac
    if shift or wd.copy_u != state.widths.u:
        u = [[(sat(rnd(re, shift), wd.copy_u), sat(rnd(im, shift), wd.copy_u)) for re, im in row]
             for row in state.u[k]]
    else:
        u = [list(row) for row in state.u[k]]
    copy = WorkingCopy(list(state.d[k]), list(state.q[k]), u, s_k, wd)

    # Rows run from the last pivot down, so a loading row can only be absorbed at its own
    # pivot. In the other order a later zero pivot sets u = x'_i / x'_j and saturates u.
    for row in range(n - 1, -1, -1):
        stream = [ZERO] * n
        stream[row] = (1 << wd.load, 0)
        weight = pf_sh(rcp(s_k, wd), 2 * wd.load) if s_k[0] else None
        sgr_row(copy, stream, weight)
    return copy


# FORWARD SOLVE
def forward(copy, steering):
    """z with U^T z = a and s = sum |z_j|^2 q_j; steering a list (N) of (re, im), LSB 2^-16."""
    wd = copy.widths
    man, drop = wd.man, wd.solve_drop
    top = wd.solve + drop
    n = len(steering)
    stream = [(grid(STEER_SCALE * re, 0, drop), grid(STEER_SCALE * im, 0, drop)) for re, im in steering]
    z = []
    s = ZERO
    for j in range(n):
        head = stream[j]
        z.append(head)
        row = copy.u[j]
        for i in range(j + 1, n):
            product = cmul(head, row[i])
            x = stream[i]
            stream[i] = (sat(x[0] - grid(product[0], wd.copy_u_frac, drop), top),
                         sat(x[1] - grid(product[1], wd.copy_u_frac, drop), top))
        power = head[0] * head[0] + head[1] * head[1]
        term = pf_mul(pf_of(power, man), copy.q[j], man) if power and copy.q[j][0] else ZERO
        s = pf_narrow(pf_add(s, term, man), man, wd.s)
    return z, s


# BACKWARD SOLVE AND NORMALIZATION
def scale_part(part, qr, drop, top):
    if qr[0] == 0:
        return 0
    return sat(grid(part * qr[0], -(qr[1] + Y_SHIFT), drop), top)


def backward(copy, z, s):
    """v with conj(U) v = D^-1 z 2^38 / s, LSB 2^-20."""
    wd = copy.widths
    man, drop = wd.man, wd.v_drop
    top = wd.v + drop
    n = len(z)
    r = pf_narrow(rcp(s, wd), man, wd.norm) if s[0] else ZERO
    v = [ZERO] * n
    for j in range(n - 1, -1, -1):
        qr = pf_narrow(pf_mul(copy.q[j], r, man), man, wd.norm)
        acc_re, acc_im = scale_part(z[j][0], qr, drop, top), scale_part(z[j][1], qr, drop, top)

        # The stream multiplier rounds each product before the sum.
        row = copy.u[j]
        for i in range(j + 1, n):
            u_re, u_im = row[i]
            v_re, v_im = v[i]
            acc_re -= grid(u_re * v_re + u_im * v_im, wd.copy_u_frac, drop)
            acc_im -= grid(u_re * v_im - u_im * v_re, wd.copy_u_frac, drop)
        v[j] = (sat(acc_re, top), sat(acc_im, top))
    return v


# WEIGHTS
def weight_of(v_re, v_im, mantissa=WGT_M_W):
    """(re, im, EXP) of one v: the smallest EXP >= 0 whose rounded parts both fit the mantissa."""
    shift = SLV_V_FRAC - WGT_BIAS
    top = 1 << (mantissa - 1)
    exp = 0
    while True:
        re, im = rnd(v_re, shift + exp), rnd(v_im, shift + exp)
        if -top <= re < top and -top <= im < top:
            return (re, im, exp)
        exp += 1


def weights_of(v, widths=SPEC):
    return [weight_of(re, im, widths.weight) for re, im in v]


def solve(copy, steering):
    """Weights (N) of one beam of a loaded bin, as (re, im, EXP) of value (re + j im) 2^(EXP - 17)."""
    z, s = forward(copy, steering)
    return weights_of(backward(copy, z, s), copy.widths)


# REFRESH
def solve_bins(state, steering, eps, floor, widths=None):
    """Weights of one beam for every bin of a trained state: steering (K) of (N) values."""
    return [solve(load(state, k, eps, floor, widths), steering[k]) for k in range(state.k)]


def refresh_weights(state, steering_by_beam, eps, floor):
    """Weights of every beam of the solve set, loading each bin once: {beam: (K) of (N)}."""
    result = {beam: [] for beam in steering_by_beam}
    for k in range(state.k):
        copy = load(state, k, eps, floor)
        for beam, steering in steering_by_beam.items():
            result[beam].append(solve(copy, steering[k]))
    return result
