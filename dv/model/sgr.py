from dataclasses import dataclass
from fractions import Fraction

import numpy as np

# PACKAGE CONSTANTS
DP_FRAC = 18  # calibrated samples, LSB 2^-18
SGR_X_W = 27
SGR_U_W = 29
SGR_U_FRAC = 20
SGR_D_W = 38
SGR_HEAD = SGR_D_W - 2
SGR_UP_GAP = 8
PF_M_W = 18
PF_E_W = 8
PF_W_INF = 40
NRG_W = 44
EXP_W = 6
EXP_MIN = -32
EXP_MAX = 31
SHIFT_W = 7
LAMBDA_W = 16
ELEM_MAX = 16
K_MAX = 128

ZERO = (0, 0)


X_LOAD_LOG = 16  # loading row element 2^16 in LSBs of 2^-18
SLV_V_W = 27
SLV_V_FRAC = 20
WGT_M_W = 14
WGT_EXP_W = 4
WGT_BIAS = 17  # a weight is m 2^(EXP - WGT_BIAS)


@dataclass(frozen=True)
class Widths:
    """Widths of the adaptive loop.

    A word given as a width and a fraction has the range 2^(width - frac - 1). The training
    stream keeps its range of +-256 when narrowed. The solve stream and v cannot have a finer LSB
    than in the package. A weight takes the smallest exponent that holds both mantissa parts,
    so its range follows from v. rcp, norm, s and p narrow one PE float word below the mantissa
    by truncation.
    """

    x: int = SGR_X_W                 # training stream parts, range +-256
    u: int = SGR_U_W                 # stored u parts
    u_frac: int = SGR_U_FRAC
    d: int = SGR_D_W                 # d and trace
    head: int = SGR_HEAD             # renormalization target bit length
    man: int = PF_M_W                # PE float mantissa
    rcp: int = PF_M_W                # correct bits of the reciprocal
    load: int = X_LOAD_LOG           # loading row element 2^load
    copy_u: int = SGR_U_W            # u parts of the working copy
    copy_u_frac: int = SGR_U_FRAC
    solve: int = SGR_X_W             # loading and forward solve stream parts
    solve_frac: int = DP_FRAC
    v: int = SLV_V_W                 # backward solve parts
    v_frac: int = SLV_V_FRAC
    weight: int = WGT_M_W            # weight mantissa parts
    norm: int = PF_M_W               # 1/s and q_j/s of the backward solve
    s: int = PF_M_W                  # s of the forward solve
    p: int = PF_M_W                  # scan result 1/s

    def __post_init__(self):
        if self.solve_drop < 0 or self.v_drop < 0:
            raise ValueError("solve stream and v take no finer LSB than the package")

    @property
    def x_frac(self):
        return DP_FRAC + self.x - SGR_X_W

    # Both words are modelled in the package LSB on a coarser grid, so a drop of b bits
    # leaves a saturation width of width + b in package LSBs.
    @property
    def solve_drop(self):
        return DP_FRAC - self.solve_frac

    @property
    def v_drop(self):
        return SLV_V_FRAC - self.v_frac


SPEC = Widths()


# INTEGER HELPERS
def rnd(value, shift):
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    top = 1 << (width - 1)
    return -top if value < -top else top - 1 if value >= top else value


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def row_energy(x):
    return sum(re * re + im * im for re, im in x)


def to_signed(word, width):
    word &= (1 << width) - 1
    return word - (1 << width) if word >> (width - 1) else word


def word32(value):
    return value & 0xFFFFFFFF


# WEIGHT WORD
def weight_word(weight):
    """TBL_DATA word of a weight (re, im, EXP): re in 13:0, im in 27:14, EXP in 31:28."""
    re, im, exp = (int(part) for part in weight)
    mask = (1 << WGT_M_W) - 1
    return (re & mask) | (im & mask) << WGT_M_W | (exp & ((1 << WGT_EXP_W) - 1)) << 2 * WGT_M_W


def weight_of_word(word):
    exp = (word >> 2 * WGT_M_W) & ((1 << WGT_EXP_W) - 1)
    return (to_signed(word, WGT_M_W), to_signed(word >> WGT_M_W, WGT_M_W), exp)


def weight_value(weight):
    """Exact value of a weight as a pair of Fractions."""
    scale = Fraction(2) ** (int(weight[2]) - WGT_BIAS)
    return Fraction(int(weight[0])) * scale, Fraction(int(weight[1])) * scale


# PE FLOAT
def pf_of(a, man=PF_M_W):
    if a == 0:
        return ZERO
    shift = a.bit_length() - man
    return (a >> shift if shift >= 0 else a << -shift, shift)


def pf_mul(a, b, man=PF_M_W):
    if a[0] == 0 or b[0] == 0:
        return ZERO
    product = a[0] * b[0]
    if product >> (2 * man - 1):
        return (product >> man, a[1] + b[1] + man)
    return (product >> (man - 1), a[1] + b[1] + man - 1)


def pf_add(a, b, man=PF_M_W):
    if a[0] == 0:
        return b
    if b[0] == 0:
        return a
    if a[1] < b[1]:
        a, b = b, a
    distance = a[1] - b[1]
    total = a[0] + (b[0] >> distance if distance < man else 0)
    if total >> man:
        return (total >> 1, a[1] + 1)
    return (total, a[1])


def pf_rcp(a, man=PF_M_W, bits=None):
    if a[0] == 0:
        raise ZeroDivisionError("PE float reciprocal of zero")
    quotient = (1 << (2 * man - 1)) // a[0]
    if quotient == 1 << man:
        return (1 << (man - 1), 2 - 2 * man - a[1])
    return (pf_cut(quotient, man, bits), 1 - 2 * man - a[1])


def pf_cut(mantissa, man, bits):
    """Mantissa truncated to its top bits, the rest zero."""
    if bits is None or bits >= man:
        return mantissa
    return mantissa >> (man - bits) << (man - bits)


def pf_narrow(a, man, bits):
    return (pf_cut(a[0], man, bits), a[1])


def rcp(a, widths):
    return pf_rcp(a, widths.man, widths.rcp)


def pf_sh(a, s):
    if a[0] == 0:
        return ZERO
    return (a[0], a[1] + s)


def pf_int(a):
    if a[1] >= 0:
        return a[0] << a[1]
    return rnd(a[0], -a[1])


def pf_value(a):
    return Fraction(a[0]) * Fraction(2) ** a[1]


# FRAME SELECTION
def select_frames(n_frames, r, train):
    if not train:
        return []
    return [f for f in range(n_frames) if f % r == 0]


# STATE OF ONE MODE
class TrainState:
    def __init__(self, n, k, widths=SPEC):
        if not 2 <= n <= ELEM_MAX or k > K_MAX:
            raise ValueError(f"no training state for N = {n}, K = {k}")
        self.n = n
        self.k = k
        self.widths = widths
        self.sweep()

    def sweep(self):
        n, k = self.n, self.k
        self.d = [[0] * n for _ in range(k)]
        self.q = [[ZERO] * n for _ in range(k)]
        self.u = [[[ZERO] * n for _ in range(n)] for _ in range(k)]
        self.e = [0] * k
        self.t = [0] * k

    # ADMISSION
    def admit(self, k, energy, lam):
        wd = self.widths
        d_max = (1 << wd.d) - 1
        exp, trace = self.e[k], self.t[k]
        top = max(trace.bit_length(), max(0, energy.bit_length() - exp) if energy else 0)
        if top > wd.head:
            shift = min(top - wd.head, EXP_MAX - exp)
        elif (trace or energy) and top < wd.head - SGR_UP_GAP:
            shift = -min(wd.head - top, exp - EXP_MIN)
        else:
            shift = 0
        exp += shift
        trace = min(rnd(trace, shift), d_max)
        scaled = rnd(energy, exp)
        self.t[k] = min(rnd(lam * trace, LAMBDA_W) + scaled, d_max)
        self.e[k] = exp
        return shift, exp

    # ROW UPDATE
    def train_row(self, k, x, lam):
        n = self.n
        wd = self.widths
        man = wd.man
        d_max = (1 << wd.d) - 1
        u_top = 1 << wd.u
        offset = 2 * (wd.x_frac - DP_FRAC)  # stream energy to 2^-36 units

        shift, exp = self.admit(k, row_energy(x), lam)
        linv = pf_sh(rcp(pf_of(lam, man), wd), LAMBDA_W)
        stream = [(sat(rnd(re, DP_FRAC - wd.x_frac), wd.x), sat(rnd(im, DP_FRAC - wd.x_frac), wd.x))
                  for re, im in x]
        weight = (1 << (man - 1), 1 - man)
        d_row, q_row, u_bin = self.d[k], self.q[k], self.u[k]

        for j in range(n):
            # shift and row weight
            d = d_row[j]
            ds = min(rnd(d, shift), d_max)
            q = pf_sh(rcp(pf_of(d, man), wd), shift) if d else ZERO
            head = stream[j]
            power = head[0] * head[0] + head[1] * head[1]
            gam = rcp(weight, wd) if weight is not None else ZERO

            # diagonal
            gain = 0
            if gam[0] and power:
                gain = pf_int(pf_sh(pf_mul(gam, pf_of(power, man), man), -exp - offset))
            d_new = min(rnd(lam * ds, LAMBDA_W) + gain, d_max)
            kap = ZERO
            if gam[0] and d_new:
                kap = pf_sh(pf_mul(gam, rcp(pf_of(d_new, man), wd), man), -exp)

            # next row weight
            if weight is not None and power:
                if ds == 0:
                    weight = None
                else:
                    term = pf_mul(pf_mul(pf_of(power, man), q, man), linv, man)
                    weight = pf_add(weight, pf_sh(term, -exp - offset), man)
                    if weight[1] + man - 1 >= PF_W_INF:
                        weight = None

            # stream and u
            bits = max(abs(head[0]), abs(head[1])).bit_length()
            kx = (rnd(head[0] * kap[0], bits), rnd(-head[1] * kap[0], bits))
            scale = kap[1] + bits + wd.u_frac - offset
            u_row = u_bin[j]
            for i in range(j + 1, n):
                u = u_row[i]
                product = cmul(head, u)
                xi = stream[i]
                xn = (sat(xi[0] - rnd(product[0], wd.u_frac), wd.x),
                      sat(xi[1] - rnd(product[1], wd.u_frac), wd.x))
                stream[i] = xn
                if kx[0] or kx[1]:
                    step = cmul(kx, xn)
                    du_re = max(-u_top, min(u_top, rnd(step[0], -scale)))
                    du_im = max(-u_top, min(u_top, rnd(step[1], -scale)))
                    u_row[i] = (sat(u[0] + du_re, wd.u), sat(u[1] + du_im, wd.u))

            d_row[j] = d_new
            q_row[j] = rcp(pf_of(d_new, man), wd) if d_new else ZERO
        return shift, exp

    # READOUT
    def factor(self, k):
        """d, u[j][i] for i > j (zero on and below the diagonal, unit diagonal implied), e, T."""
        return list(self.d[k]), [list(row) for row in self.u[k]], self.e[k], self.t[k]

    def words(self, k, j, i):
        n = self.n
        if k >= self.k or i >= n or j >= n:
            return [0, 0, 0, 0]
        if i > j:
            re, im = self.u[k][j][i]
            return [word32(re), word32(im), 0, 0]
        if i == j:
            d = self.d[k][j]
            man, exp = self.q[k][j]
            if to_signed(exp, PF_E_W) != exp:
                raise OverflowError(f"q exponent {exp} of bin {k} row {j} leaves PF_E_W")
            return [d & 0xFFFFFFFF, d >> 32, man, word32(exp)]
        if j == 1 and i == 0:
            trace = self.t[k]
            return [word32(self.e[k]), trace & 0xFFFFFFFF, trace >> 32, 0]
        return [0, 0, 0, 0]

    def covariance(self, k):
        """U^H D U 2^e as complex floats in LSBs of 2^-36, the conjugate of Phi."""
        n = self.n
        unit = np.eye(n, dtype=complex)
        scale = float(1 << self.widths.u_frac)
        for j in range(n):
            for i in range(j + 1, n):
                re, im = self.u[k][j][i]
                unit[j, i] = complex(re, im) / scale
        diag = np.array(self.d[k], dtype=float)
        return (unit.conj().T * diag) @ unit * 2.0 ** self.e[k]
